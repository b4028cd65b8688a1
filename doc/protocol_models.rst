Protocol models
===============

Two Murphi models check the retransmission protocol and the commit pipeline
that runs it. They were written from the architecture before the slot table
RTL, at the smallest sizes at which requests collide, and ``make model`` runs
them with rumur. Neither runs in CI. The times were taken by
``formal/murphi/run_models.sh``, the script behind ``make model``, on a
machine shared with other jobs, with two threads for the commit pipeline rows
and every core for the message model.

.. list-table::
   :header-rows: 1
   :widths: 22 38 20 20

   * - Model
     - Configuration
     - States
     - Time
   * - ``retransmit.m``
     - three workers, window 2, lossy and duplicating links both ways
     - 98,113
     - 8 s
   * - ``commit_pipeline.m``
     - one flow, two workers, window 2, slot reuse
     - 2,696,161
     - 144 s
   * - ``commit_pipeline.m``, three workers
     - three workers, two sequences, no slot reuse
     - 2,348,364
     - 271 s

What they check
---------------

The message model has the workers, the engine's classification of the
interface specification (section Classification) and the result store. It
checks that every contribution is applied at most once, that a slot completes
exactly when its bitmap equals the mask, that no slot is reused before every
worker holds its previous result, that each result holds exactly the
contributions of its generation, and that the workers can always finish.

The pipeline model steps the design cycle by cycle: both lanes with their
buffer entries, the serialized commit with lane 0 first in a tie and its one
forward, the slot table, the scheduler with its eligibility, merge and hold
rules, the egress's busy answer one cycle after the query, with the last
query of an idle lane kept as the design keeps it and a merge taking the
answer of either lane, a pass of four
cycles with the six-cycle fold gap, the result and re-send queues and an
egress whose ready is free. It checks ownership, data, order, and that waiting
work can always move on. Rumur's own liveness check
did not finish within five minutes, so progress is checked as an invariant: a
contribution or send that waits always has a commit, a pass or a send that can
still happen.

Decisions taken in the models
-----------------------------

The plan leaves some points open, and the models settle them as the RTL does.
A copy of a contribution leaves the network once its sender holds the result.
A lane's next packet ends only after its previous packet has committed,
because a packet is nine beats. Oldest means first in commit order. Two heads
merge only with the same sequence and consecutive counts, and when a merged
completing pass is held, the older head goes alone. The egress alternates
between its queues at packet boundaries, a result may start while its fold
runs, and a retransmit that finds the re-send queue full is dropped.

Findings
--------

Each finding is a directed test in the top-level list.

#. The hold of a completing pass behind a send of its slot must count only
   sends of another sequence. Counting a re-send of the slot's own sequence,
   which waits for that very result, deadlocks.
#. A re-send may read the result store only when the stored flow and sequence
   match, or it sends the previous generation.
#. The forward from the write stage to the read stage of the commit pipeline
   is needed: without it a duplicate one cycle behind its original is applied.
#. The six-cycle gap before a completing pass is needed in the model's
   pipeline. The RTL's datapath reads late enough that four would do, and it
   keeps six.
#. The hold for room in the result queue matters only when more slots
   complete than the queue holds. The result queue now has a place for every
   slot, so that hold is gone, and the finding's test instead stalls the port
   while flows run past their windows, so that completing contributions wait
   for the busy hold.
#. The ordering hold never changed the state space of the small models. It
   matters when a slot's contributions wait behind another slot's held
   completing pass on one lane while later ones arrive on the other. Its test
   holds that pass by the pending result of its own slot's previous
   generation.
#. A done slot receiving ``d = -W`` is reachable, through an old duplicate
   after the next generation completed, and is stale.
#. The re-send from an active slot at ``d = -W`` is needed for progress.
#. Too-new and out-of-window drops never happen with workers that follow the
   protocol.
#. The sequence space must exceed twice the window. The 24-bit space does.

What the models leave out
-------------------------

Teardown and abort passes, bad frames, several flows, reset, counters and the
element data are not modelled. A result is the set of its contributors. The
pipeline model has two buffer entries a lane instead of four, a re-send queue
of one entry, results of one beat and a three-cycle fold, which keeps it
under five minutes, so a port stall between the beats of one send is not
modelled. The one-cycle delay of the result descriptor and the abort's busy
answer are argued by hand in the design description. The three-worker run drops slot reuse and duplicates, and has a
one-cycle fold and one-beat results, to fit the same limit. The message model
uses a sequence space of 8 in place of the 24-bit one, with the wrap two
sequences into its run of six, and the pipeline model runs three sequences
with no wrap.
