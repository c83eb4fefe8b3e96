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

==========  =====  ================================  ====================  ===========
queue       depth  entry                             TMR                   bound
==========  =====  ================================  ====================  ===========
index       12     decoded index word (head reg.)    whole entry           reads in
                                                                           flight
source      7      scatter source word (head reg.)   poison, pointers      reads in
                                                                           flight
response    8      back word, poison                 poison, pointers      back reads
                                                                           from load
descriptor  8      control; lane selects or run      control, cancel bits  its count
                   word (one field), byte mask
==========  =====  ================================  ====================  ===========

Front reads reserve their queue slot at load and may fill the whole queue.

Back reads are counted from their load until the assembly takes their word,
so the response queue cannot overflow. A back response that arrives when the
queue is empty and the assembly waits for it is used in its own cycle.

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
read is granted only when the write queue is empty; the walk then has the
next runs' reads, or the fetch its front reads, ready for the cycles the
assembly waits on it.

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

Measured in those runs (worst of the repeats): 7 to 11 idle cycles for every
pattern except a scatter with all indices equal (14 or 15). The split above
comes from per-cycle traces of identity, random and all-equal cases of both
parameter sets. The scrubber's reads come on top: one every SCRUB_INTERVAL
cycles of the command's whole duration, which is longer than S, so at
SCRUB_INTERVAL = 16 a long command gets about S / 240 more scrub reads than
the bound's ceil(S / SCRUB_INTERVAL) (20 for the random int8 scatter of 256
registers, S = 4796), and those come out of the 24 idle cycles.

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
  in the same cycle, so a run's credit is held before its read.
* A poisoned index word, or a poisoned scatter source word at its register's
  first element, makes the walk commit the marker unit and stop the slice.
  A scatter run that the element ends is closed and written first.
* The assembly makes the first poisoned unit of a command the marker
  ``{write 0, last 1, aborted 1}``, sets the channel's aborted bit and pulses
  the abort report one cycle later. Later units of the channel, and all units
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

