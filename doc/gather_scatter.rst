=====================================
Gather/scatter unit: internals
=====================================

How ``iv_gs_unit`` meets the specification's section "Gather/scatter
unit". Behaviour, ports and entry fields are the specification's; this page
covers the inside: stages, queues, budget accounting, how a response finds
its work, and the abort and credit bookkeeping.

.. contents::
   :local:

Stages
======

::

   start --> context (TMR)
               |
   FETCH       +--> front reads: index words (scatter: source word first)
               |        |
               |        v        back reads (from the walk)
               |   request register (one, TMR) <--------------------+
               |        |                                           |
               |        v                                           |
               |   pool port -- 3 cycles --> response               |
               |                               |                    |
               |        tag.step_end = 1       |  tag.step_end = 0  |
               |      +------------------------+-----------+        |
               |      v                                    v        |
               |   index queue (decoded)       response queue       |
               |   source queue                (grant order)        |
               |      |                                    |        |
   WALK        +--> chunk of up to 4 elements ---------------------+
                    credit at each commit                  |
                      |                                    |
                      v                                    v
   ASSEMBLY        descriptor queue ---> descriptor + its response ---> word
   OUT             Hsiao encode ---> output register ---> write queue

========  ===================================================================
stage     what happens in one cycle
========  ===================================================================
fetch     one front read into the request register: the next index word of
          a started register, or a scatter source word; a register is started
          by its first front read (budget check). The slice's first read is
          loaded in the start cycle from the incoming command fields

response  a front response is decoded into the index queue (range check
          against s, absolute word address, lane, pairwise address equality
          of the four elements) or pushed into the source queue; a back
          response goes to the response queue (or straight to the assembly)
walk      one chunk of the head index word: from the next element up to the
          first in-range element that needs another word; at most one back
          read and one commit
assembly  one descriptor: gather lanes into the destination word, or a
          scatter run over its base (response, forwarded word or none)
out       the completed write unit, encoded, held until the write queue takes
          it
========  ===================================================================

A chunk covers up to four elements, so int8 identity indices walk a
register in two cycles and int16 in one. The walk's compare chain starts at
flops: the index and source queues keep their oldest entry in a head
register, and an index entry holds each element's word address and the six
pairwise equalities (of the word offsets), computed in the response cycle.
Everything the walk does not need at once is taken off its path: a
register's refund reaches the budget a cycle later, the three budget
outcomes are summed from flops and only selected, and ``wr_inc`` is a
difference of element indices held in flops. The request register takes one
read a cycle, chosen as described in "Request order" below. A response never
reaches a request in its own cycle.

Queues
======

==========  =====  ================================  ================================  ===========
queue       depth  entry                             protection                        bound
==========  =====  ================================  ================================  ===========
index       8      decoded index word (head reg.)    parity per slot, TMR head         reads in
                                                                                       flight
source      7      scatter source word (head reg.)   parity per slot, TMR head         reads in
                                                                                       flight
response    5      back word, poison                 parity per slot                   back reads
                                                                                       from load
descriptor  6      lane selects or run word, byte    parity per slot; channel, read,   its count
                   mask, entry fields                unit end and run bits TMR
forwarding  7      assembled run word                parity per word                   GsFwdRuns
==========  =====  ================================  ================================  ===========

Front reads reserve their queue slot at load and may fill the whole queue.

Back reads are counted from their load until the assembly takes their word,
so the response queue cannot overflow. A back response that arrives when the
queue is empty and the assembly waits for it is used in its own cycle.

Why each depth (a read loaded in cycle t is granted at t + 1 at the earliest
and its response is decoded in t + 4, so a loop from a load to the entry it
fills is five cycles). Each is the smallest the reasoning below allows; of
the smaller values only a source queue of 4 was run at the top level:

* index, 8: the walk's back read goes first once ``IdxAhead`` = 6 index
  words are queued or in flight, which covers the five-cycle loop; the two
  slots above it let the fetch keep loading in the cycles the walk has no
  read, so the port does not idle when the walk catches up.
* source, 7: a scatter fetches a register's source word before its index
  words, so the source queue limits how far the fetch runs ahead. A random
  scatter's walk waits on merge reads (the write queue has priority at the
  port), and the front reads loaded meanwhile are what keeps the port busy:
  with 4 source slots the random int16 scatter at R = 64 (the top-level
  latency target at the defaults) took 643 cycles against its bound of 639,
  with 18 more idle port cycles; raising the response and descriptor queues
  to 8 did not change that.
* response, 5: one back read a cycle, each counted for the five cycles from
  its load to the assembly.
* descriptor, 6: every back read has a descriptor waiting for its response
  for those five cycles, plus one descriptor without a read (a chunk that
  shares the previous word, a forwarded run) so the walk does not wait.
* forwarding, 7: fixed by the forwarding argument below (``GsFwdRuns`` =
  ``WqDepth`` - 1), not by timing.

With these depths (index, response and descriptor down from 12, 8 and 8)
the unit bench's directed cases keep its idle-port check, at most 24 idle
port cycles per command alone, in all three bench configurations; the
top-level tests measure the cycle bound itself.

Protection
==========

Sequencing state is in TMR registers: the command context, slice control,
budget and refund, fetch position, walk state, request register, queue
pointers and counts, read counters, the descriptors' steering bits and
cancel bits, forwarding tags, the unit's poison and parity accumulators, the
output register's control, the aborted bits and the abort report. Queue
payloads are plain flops with one even parity bit per entry (the stored bit
is the XOR of the payload, so a good slot XORs to zero). One upset in an
entry is found; the entry is never corrected.

Where each check sits (none is on a path into a decision of its own cycle):

==============  ============================================================
entry           checked
==============  ============================================================
index, source   when the slot moves into the queue's head register; the
                result is stored in the TMR head as the entry's parity flag.
                The walk treats a flagged entry as a poisoned word, so a bad
                index never steers a request
response        when the assembly takes it from the queue (not a response
                used in its own cycle: it was never stored)
descriptor      when the assembly takes it
forwarding      when the assembly takes it as a run's base
==============  ============================================================

The assembly's checks go only into flops: the unit's parity accumulator and
the output register. A write unit that met a parity error (or a poisoned
word) is loaded into the output register as usual and, one cycle later,
turned into the marker ``{write 0, last 1, aborted 1}`` in place, before it
is offered to the write queue; in that cycle the channel's aborted bit is set
and the abort is reported with its code a cycle after. The report therefore
reaches the scheduler before the marker can retire. The abort code is
``GS_PARITY`` when the unit met a parity error (alone or with a poisoned
word), else ``UNCORRECTABLE``. ``gs_fe_parity_err_o`` pulses once for each
entry found (several found in one cycle give one pulse); a forwarding word
is counted only for a live unit, since later units of an aborted command may
take the same word again. An index or source entry found in a slice that is
then abandoned is counted, and its command re-reads the word in its next
slice.

The working registers beside the queues (the merge buffer, the held gather
source word, the gather assembly word) are plain flops without a code; the
output word is a Hsiao codeword from the encoder on.

Fault injection
===============

Each payload array is a plain unpacked array of packed vectors, reachable
through the simulator's signal handles (the unit bench's parity test flips
bits through them):

===============  ============================================  ===========================
payload          array (from the top: ``u_gs.``)               slot layout
===============  ============================================  ===========================
index entries    ``u_idx_fifo.slot_q[0..6]``                   ``{parity, idx_ent_t}``
source words     ``u_src_fifo.slot_q[0..5]``                   ``{parity, poison, word}``
responses        ``u_rsp_fifo.slot_q[0..4]``                   ``{parity, poison, word}``
descriptors      ``u_desc_fifo.slot_q[0..5]``                  ``{parity, desc_pay_t}``
forwarding       ``fwd_word_q[0..6]`` (0 newest)               ``{parity, word}``
===============  ============================================  ===========================

A slot holds an entry while the queue's count says so: the oldest stored
entry is at ``rd_ptr_q``, and the index and source queues keep their oldest
entry in the head register (the ring holds ``ring_count_q`` entries). The
head registers are TMR and are not injection targets.

Request order
=============

The request register takes one read a cycle: a front read of the fetch or
a back read of the walk. Which one goes first is decided from flops only:

* the walk's back read goes first while ``IdxAhead`` = 6 index words are
  queued or in flight (enough to cover the five cycles from a front read's
  load to its decoded entry);
* otherwise the front read goes first.

Whichever goes second takes every cycle the first has no read, so the
register is empty only in a cycle where neither has one. With the front read
always first (and five index and two source slots kept free while the
assembly did not wait on a back response) the walk fell behind, the index
queue filled, and each walk cycle without a read (a gather's second index
word of a register, a scatter chunk that ends no run, a run that needs no
merge read) left the port idle: 36 idle cycles for the int8 identity gather
of 64 registers and 35 for the random int8 scatter, against 7 to 11 with
this order. Front reads first in the command's last registers was tried
too: it shortened some gathers' ends by a cycle but left random scatters
without reads to fill the walk's cycles at the end, and it is not used.

The write queue has priority over the unit at the port, so a scatter merge
read is granted only when the write queue and the bus window are idle; the
walk then has the next runs' reads, or the fetch its front reads, ready for
the cycles the assembly waits on it.

Idle port cycles
================

The specification's cycle bound allows the port 24 idle cycles in a whole
command. With the request order above, a command alone on the engine leaves
the port idle only at its start and its end; in the cocotb runs of the
top-level latency targets (R = 64 at the defaults, R = 256 at the second
parameter set), no idle cycle fell between the first grant and the command's
last reads. Where each one goes:

============================  ======  ==============================================
part of the command           cycles  why
============================  ======  ==============================================
start                         4       the CMD_HI acknowledge, the command FIFO, the
                                      scheduler and the sequencer's load; the unit
                                      loads its first read in the start cycle and it
                                      is granted in the next
first index response          0       the fetch keeps issuing front reads for the
                                      five cycles until the walk has its first entry
slice rollover                0       without a preload a fresh budget is added in
                                      the cycle the register starts
steady state                  0       one of fetch and walk has a read for every
                                      cycle (see "Request order")
end: last index word          0-5     the fetch has nothing left, so walk cycles
                                      without a read idle; a scatter whose indices
                                      are all equal writes its only run at the end
                                      and waits here for the whole chain
end: last read to last write  1-4     three-cycle read, output register, write
                                      queue
end: last write to DONE       2       the write queue's retire and the interrupt
============================  ======  ==============================================

Measured in those runs with the earlier, deeper queues (worst of the
repeats): 7 to 11 idle cycles for every pattern except a scatter with all
indices equal (14 or 15). The split above comes from per-cycle traces of
identity, random and all-equal cases of both parameter sets. The scrubber's
reads come on top: one every SCRUB_INTERVAL cycles of the command's whole
duration T, so the bound counts them over T, not over S: with T = S + k + 24
and k <= ceil(T / SCRUB_INTERVAL), k <= ceil((S + 24) / (SCRUB_INTERVAL -
1)), and the bound is S + ceil((S + 24) / (SCRUB_INTERVAL - 1)) + 24. The
24 idle cycles are then the unit's alone.

Budget accounting
=================

The budget register starts a slice at B = max(3 x SLICE, W). A register
reserves its worst case W when its first front read is loaded, and returns
the unused part when the walk closes it:

=======  ==========================================================================
unit     charged slots and the closing point
=======  ==========================================================================
gather   its index reads, source reads, tail read and write; closed with its
         write's commit
scatter  its source and index reads and every run whose last element it holds;
         on its last element the reservation drops to the two slots a final
         run may still need, and the register closes at the next register's
         first chunk (a run ended there is charged to it) or at the flush
=======  ==========================================================================

A register starts only if its W fits the budget left. When it does not:

* no live preload: a fresh budget B is added and the register starts in the
  same cycle (no gap, the open run kept);
* live preload: the fetch waits until every started register has returned
  its reservation, then the slice ends. The walk finishes, a scatter writes
  out its open run (or an entry without a write for skipped elements), and
  ``done`` reports the next register once the request register is empty.
  If the preload goes away first, the slice carries on.

Slots of a slice therefore never exceed B times the budgets started, and
with a preload waiting from the start never exceed B.

How a response finds its work
=============================

================  =============================================================
tag field         use
================  =============================================================
``chan``          command channel (the top checker's range check)
``opnd``          VS2 index word, VS1 source word, VD old destination word
``step_end``      1: front read, 0: back read
``dest``          front: slice generation (2 bits) and register index;
                  back: its descriptor's slot
``first``         front: second index word of an int8 register
``last``          front: the command's last register
================  =============================================================

Front responses carry the slice generation: those of an abandoned slice are
dropped, and the front queues are flushed at every start. Back responses come
in grant order, which is descriptor order, so the assembly takes the response
queue head for every descriptor with a read. A back read withdrawn before its
grant (a dropped slice) sets its descriptor's cancel bit; the assembly then
treats the descriptor as poisoned instead of waiting.

Gather descriptors fill lanes of one destination register: a chunk's word is
its response or the word held from the chunk before, out-of-range lanes take
zero, and a tail descriptor copies the lanes past the count from the old
word. A register's first descriptor clears its poison; its last loads the
output register. Scatter descriptors are whole runs: the run word and its
hit mask over the base.

Forwarding
==========

The walk keeps the tags (channel, word) of the last ``GsFwdRuns`` scatter
runs it committed; the assembly keeps their finished words in the same
order. At a run's commit the newest matching tag gives the distance to its
base word; a full hit needs no base, and no match means a merge read. A
command's first slice drops its channel's tags.

Aborts and credits
==================

* A credit is taken at each commit (gather: a register's last chunk; scatter:
  a run's end, the flush, a poisoned word). The commit and its merge read are
  in the same cycle, so a run's credit is held before its read. A commit also
  needs no pool window request at the port (``fe_gs_win_req_i``, the front
  end's request flop): the write queue outranks the bus, so commits from
  words already held would refill it in every cycle the bus waits. The walk
  then waits as it does for a credit.
* A poisoned index word, or a poisoned scatter source word at its register's
  first element, makes the walk commit the marker unit and stop the slice.
  A scatter run that the element ends is closed and written first. An index
  or source entry flagged by its parity check counts as poisoned here.
* The first poisoned unit of a command, or the first that met a parity
  error, waits a cycle in the output register and becomes the marker
  ``{write 0, last 1, aborted 1}`` there; in that cycle the channel's aborted
  bit is set, and the abort report (with its code) pulses one cycle later,
  while the marker is offered. Later units of the channel, and all units
  while the scheduler holds it ABORTING, leave without a write, last or flags.
  The aborted bit stops the walk and withdraws the request; the first slice of
  the channel's next command clears it (the channel is halted until software
  resumes it, long after the aborted command's last units have left).
* Run falling without ``done`` abandons the slice: the request is withdrawn,
  nothing more is committed, committed units still give their entries.

Checker window and the forwarding argument
==========================================

The specification's argument covers a write from its commit to its port
grant. The unit sees a write only until it leaves its output register, so
the bound checker tracks each committed unit from the walk's commit to that
push, and asserts that no merge read is granted while an older tracked unit
of the same channel holds the same word. The checker's window is the first
part of the spec's: it catches a forwarding miss inside the unit's own
pipeline, not one whose write waits in the write queue. That last part rests
on the credit count (at most ``WqDepth`` units hold credits, and the unit's
window holds ``GsFwdRuns`` = ``WqDepth`` - 1 runs); the unit bench covers it
through the written words and the stale flag of every read.

