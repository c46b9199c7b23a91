Metadata protocol
=================

The counter tree, the metadata cache and the tracker's line locks keep data
fresh only if a small set of ordering rules holds between verify walks,
write-backs, counter increments and re-encryption sweeps. Those rules were
checked in two Murphi models before ``ang_tree`` and ``ang_mcache`` were
written. The protocol model was later extended with the MSHR reservation, the
admission claim and the retried write-backs of buffered MAC lines, as Unit
interfaces states them (ang_tree and ang_mcache), and the pipeline model was
moved to the chained line-lock table of rule 13. The protocol model
(``model/protocol.m``) exchanges messages between the metadata cache and
memory, with an attacker on the memory side. The pipeline model
(``model/pipeline.m``) steps the line-lock table and the metadata pipeline
cycle by cycle. ``make model`` generates both verifiers with rumur, compiles
them and runs them on two threads. A run fails if the verifier reports an
error, misses a cover point or is cut off after 900 s. The target is not part
of continuous integration.

Rules
-----

The models settle the following rules, which the architecture leaves open or
which its first form got wrong. They are stated here as rules for the
specification and for the RTL of ``ang_tree``, ``ang_mcache``, ``ang_reenc``
and the tracker. Rules marked with a case name were changed after the model
found a counterexample, and the case is kept in ``dv/tests/cases/``.

Verify walks and fills
~~~~~~~~~~~~~~~~~~~~~~

1. A read of a missing counter block starts a verify walk over the missing
   lines from the block up to the first line found in the cache or the
   failed-write-back buffer, or up to the root.
2. A write to a clean counter block needs every clean ancestor up to the first
   dirty one in the cache, because the counter advance writes into each of
   them. Missing ancestors are fetched by a verify walk before the increment.
3. A walk is admitted only when there are free MSHRs for every line it
   covers, plus one for the page's first MAC line when the counter block is
   fetched and that MAC line is neither cached nor being filled. It is not
   admitted while any of those lines has an MSHR of another walk or fill, or
   has a write-back or masked write in flight. A fill therefore never waits
   for a write once it is issued.
4. The walk takes the counter of its topmost line from the cached parent at
   admission in the models. That counter cannot change before the walk ends,
   because it changes only when the line it counts turns dirty, which needs
   that line in the cache. The RTL takes the counter earlier, at the walk's
   probe. Another walk can install a line of the path between the probe and
   the admission, and that line can turn dirty and be written back under a
   newer counter, so a walk whose check fails after such an install starts
   over instead of counting a fault (design review, row 71). The models do
   not hold this case.
5. A line whose counter in its parent is zero is taken as all zero without a
   fetch, but its walk still holds an MSHR for it until the walk installs it,
   so that a second walk over the same line waits
   (``model_zero_counter_walk_overlap``).
6. Lines are installed only after the whole walk has verified top down. A walk
   that fails installs nothing.

Write-backs
~~~~~~~~~~~

7. A write-back takes the line out of the cache into its write-back entry,
   which pins the parent until every part of the write-back has an OKAY B.
8. A counter block's write-back is its line write and its MAC. The MAC goes
   into the page's first MAC line when that line is cached, is held in the
   MSHR and merged when the line has a fill outstanding, and otherwise goes
   out as a byte-masked write.
9. A masked MAC write waits while any write to its MAC line is in flight,
   including that line's own write-back and its retry, because memory can
   complete two writes to one line in either order
   (``model_block_tag_overtakes_mac_write_back``). The RTL meets rules 8
   and 9 by allocating the MAC line in the cache instead of sending a masked
   write, so the MAC reaches memory with the line's next write-back and two
   writes of one MAC line are never in flight together.
10. An error B on either part of a write-back reissues that part once. A
    write that gets an error B is taken as not done.
11. After a second error the line goes to the failed-write-back buffer, which
    releases the parent. The buffered line serves lookups as a clean line. A
    buffered line that has to change, as a counter block being written or as
    a node whose child turns dirty, moves back into the cache, which needs a
    free way and its parent in the cache. Its parent's counter for it then
    advances as for a clean line, because its content has already gone out on
    the bus under the current counter.
12. When the buffer is full the line is dropped. Its next fetch fails its
    check, which is the expected outcome and not a false error.

Line locks and the metadata pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

13. The lock table is fully associative and has 256 entries in pools by
    index range: 184 for user reads and writes, 8 for walks, 32 for sweep
    lines and 32 for commands. User writes may hold at most 120 of the user
    entries. One operation enters a cycle. Its line is compared with every
    valid entry that is the youngest of its line and is not freed in that
    cycle. A user read whose match is an open user-read entry joins it, adds
    one to its readers and waits exactly when that entry waits. Any other
    operation takes a new entry of its pool, and it stalls before it enters
    while the pool is full or, for a user write, while user writes hold 120
    entries. On a match it waits for the matched entry, which stops being
    the youngest, is closed to readers and records the new entry as its
    successor. Walks, sweep lines and commands hold their line alone, reads
    included. An entry is freed when its last reader leaves or its one
    holder releases it, and its successor is then granted. The grant clears
    the successor's wait flag at once and reaches the trackers a cycle
    later, so a read that joins in the cycle of the grant still waits and
    takes the grant in the next cycle. A holder must be granted before it
    releases. A failing operation (refused by policy, an empty write or a
    dropped sweep line) therefore waits for its grant before it frees its
    entry, because an entry freed while it waits would grant its successor
    while the older holder still holds the line.
14. A read is sent in the cycle its operation enters. If the operation
    waits, the read's data is dropped and the read is sent again once the
    grant is seen. A granted read holds its entry until its check has
    passed.
15. A counter operation enters the metadata pipeline only after its line lock
    is held and its policy is known.
16. The metadata pipeline takes one operation a cycle. It reads the counter
    block and the sweep context in its first stage and writes them in its
    second, and the first stage takes the second stage's result when both
    touch the block in the same cycle. Without that bypass two increments in
    consecutive cycles repeat a counter value. The RTL pipeline is deeper. It
    reads its lines in stage 1, writes them in stages 3 and 4, and forwards
    each write to the reads of its line that it overtakes, which keeps the
    rule at that depth. The pipeline model checks only the two-stage form.
17. Misses to one counter block merge in its one MSHR, and the merged
    operations re-enter arbitration when the fill returns.
18. An overflow installs the new major, the cleared minors and the sweep
    context in one operation. The overflowing write takes minor 1 under the
    new major and marks its own line swept.
19. A write to an unswept line advances that line's cleared minor under the
    new major and marks the line swept in the same operation. The sweep
    rewrites each remaining line under the new major and minor 0, holding
    the line lock from its read to its B.
20. A sweep context stays busy, and its page stays under sweep, until the B
    of the sweep's last write has returned (``model_sweep_context_reuse``).
21. A write that would overflow a page under sweep leaves the metadata
    pipeline and is offered again only when the context is free. If it kept
    its turn in arbitration it could starve the read whose lock the sweep is
    waiting for (``model_overflow_retry_starves_sweep``).
22. A table write drops the cached policy when it commits and holds the table
    line's lock until its B, so a walk cannot fetch the old table line.

Protocol model
--------------

The model holds two counter blocks under one level-1 node, whose level-2
parent has its counter in the on-chip root. Each counter block keeps its MAC
in its page's MAC line. A MAC is represented by the (line, content, parent
counter) it was computed over, and it verifies only against exactly that
triple. Memory answers every request slot in any order, and every answer is
checked against the engine state that should be waiting for it.

.. list-table:: Protocol model sizes
   :header-rows: 1

   * - Item
     - Size
   * - Tree lines
     - 2 counter blocks, 1 level-1 node, 1 level-2 node
   * - Cache ways
     - 3 for tree lines, 1 for MAC lines
   * - MSHRs
     - 4, shared by walks and MAC line fills
   * - Failed-write-back buffer
     - 1 entry, shared by tree lines and MAC lines
   * - Walk slots and MAC-line write-back slots
     - 1 per page
   * - Tree-line write-back slots
     - 1 per line
   * - Counter source
     - values 1 to 6
   * - Writes
     - 1 per counter block (2 to the first block in the fault mode)

The model has three start states, which are explored in the same run.

.. list-table:: Protocol model modes
   :header-rows: 1

   * - Mode
     - Behaviour
   * - traffic
     - Data accesses also fill and dirty the MAC lines. Reads that find no
       MSHR for a MAC-line fill take the MSHR reservation, and walks that
       wait in admission take the admission claim.
   * - replay
     - The attacker acts once.
   * - fault
     - Memory answers up to four writes with an error B. Data accesses fill
       only MAC lines that are held in the failed-write-back buffer.

The attacker keeps, for every line, the content and MAC that memory held
before the engine's last write to it. It can put back the old content, the old
MAC, both, or a whole old subtree under either node.

A MAC line whose write-back fails twice goes to the failed-write-back buffer
and takes no way. A walk takes the block MAC from the buffer. A data read
still fetches the line, and its fill installs the buffered MAC clean and
leaves the entry in place. A store to the cached line, or a block MAC that
reaches the line, takes the buffered MAC and frees the entry. A buffered line
is also written back again from the buffer, one line at a time, once no fill
or write of it is in flight. On OKAY the entry is freed, an error B is
answered by one more write, and a second error leaves the entry and starts a
pause of all retries. The pause has no length in the model and can end at any
step. A dirty MAC line is written back only after a retried write of it has
been answered. When the buffer is full the line is dropped.

While a read holds the MSHR reservation, the fills of other reads are
allocated only when two MSHRs are available, and walks only when one stays
available after them. The reservation passes to the other page's read when
its owner allocates or finds its MAC line cached or being filled. A walk that
waits in admission can take the admission claim at any step. While it is
held, other walks are admitted only while the claimant's need stays
available after them, and fills other than the reservation owner's only
while that need plus one stays available. The need counts one more MSHR
while the reservation is held.

.. list-table:: Protocol model checks
   :header-rows: 1

   * - Check
     - Meaning
   * - stale line accepted
     - Every line that passes verification equals the engine's last value for
       it, so no replay is accepted on the next dependent read.
   * - integrity error on honest memory
     - A failed check is allowed only on a line the attacker changed, or one
       dropped from a full failed-write-back buffer.
   * - counter value repeated for a line, two contents tagged under one counter
     - No line gets a parent counter twice, no minor is reused, and no line
       is written with two contents under one parent counter.
   * - write-back needs a fill, every dirty line has its parent cached
     - A write-back always finds its parent's counter on chip.
   * - unexpected read, write or masked write response
     - No answer arrives for which the engine has no waiting entry.
   * - no fill lost or duplicated
     - Every read in flight has exactly one waiting fill, every tree-line
       fill belongs to exactly one walk, and a walk that fetches its MAC line
       owns that fill.
   * - mac lines hold the true content
     - A cached or buffered MAC line read from memory that the attacker has
       not changed holds the last block MAC placed for its page, unless a
       write-back of the line was dropped.
   * - reservation owner's mshr is not taken, reservation owner asks
     - Once an MSHR is available while the reservation is held, it stays
       available until the owner allocates or finds its MAC line, and the
       owner is a read that still asks.
   * - one retry at a time, claimant waits in admission
     - At most one buffered MAC line is being written again, and the claim
       is held only by a walk that waits in admission.
   * - quiescent (liveness)
     - From every reachable state, a state can be reached with no request,
       walk, fill or write outstanding, no reservation or claim held, and no
       MAC line in the failed-write-back buffer.

Pipeline model
--------------

The model steps one clock per transition. Each cycle takes at most one
outside event (a read answer, a write B, a metadata fill, an eviction of the
counter block, an arriving write or read, or a table-write command). The
trackers then see the grants of the previous cycle, the second and first
metadata stages run, and every client advances in a fixed order. Last, one
waiting operation enters the lock table. Any waiting operation can be the
one, so every arbitration order is explored. Entries freed in the cycle are
already free when it enters. An entry keeps a ghost rank, its age among the
valid entries of its line, for the order check.

.. list-table:: Pipeline model sizes
   :header-rows: 1

   * - Item
     - Size
   * - Lines
     - 2 data lines of one page and 1 table line
   * - Lock entries
     - 5 (2 user, 1 walk, 1 sweep line, 1 command)
   * - Clients
     - the walker, the sweeper and the command engine, with 2 read trackers
       and 1 write tracker in the lock mode, and 1 read tracker and 2 write
       trackers in the metadata mode
   * - Counters
     - minors overflow on the second write to a line, one sweep context
   * - Budget
     - 2 user writes in the lock mode, 3 user writes and 1 table write in
       the metadata mode, reads and failing operations without limit

The model has two start states, which are explored in the same run.

.. list-table:: Pipeline model modes
   :header-rows: 1

   * - Mode
     - Behaviour
   * - lock
     - Two readers share and chain entries with the writer and the sweep.
       User reads can be refused by policy, and user writes can be refused
       or empty. There is no table write, so the policy is walked once.
   * - metadata
     - Two writers reach the second overflow of the page and the parked
       write, and a table write drops the policy. No user operation fails.

.. list-table:: Pipeline model checks
   :header-rows: 1

   * - Check
     - Meaning
   * - two granted holders of a line
     - Two trackers that hold one line at the same time are readers of one
       entry.
   * - holder granted out of entry order, oldest entry of a line waits
     - An entry is granted when, and only when, it is the oldest valid
       entry of its line.
   * - write in flight without its line, counter operation before its hazards cleared
     - Every write in flight and every counter operation holds its granted
       line lock.
   * - read returns a value other than the last committed one, integrity error on honest memory
     - A read returns the last committed version under the counter it was
       written with. The same holds for the sweep's reads and the walker's
       table reads.
   * - writes to a line out of order
     - Writes to a line land in memory with strictly increasing counters and
       never go back to an older version.
   * - counter value repeated for a line
     - Every write and sweep write of a line uses a counter above all earlier
       ones.
   * - second sweep context
     - No overflow reuses a busy context.
   * - quiescent (liveness)
     - From every reachable state, all clients can become idle with the lock
       table empty.

What the models leave out
-------------------------

Both models are cut to the smallest sizes at which the cases above collide,
so that each run ends within about 300 s on two threads. The liveness
check is existential. It shows that no state is stuck, but not that every schedule
makes progress, so starvation under an adversarial arbiter is not covered.

The protocol model leaves out the following.

* Data lines. Their freshness is represented by the counter block minor.
* Splicing and relocation, which a MAC that names its line catches by
  construction.
* The refetch after a failed check, read error responses, page
  initialization and key retirement.
* The attacker and write errors in one run, since each mode has only one of
  them, and more than one attack a run.
* Data fills of MAC lines in the replay mode, and in the fault mode of lines
  that are not in the failed-write-back buffer. Stores to cached MAC lines
  are taken in every mode.
* The fields of a MAC line. The model's MAC line holds only the block MAC,
  so a store that takes the buffered fields changes no value, and the rule
  that a store's field wins over the buffered one is not checked.
* The split of the failed-write-back buffer. Its one entry is taken by a
  tree line or a MAC line, so the entries kept for tree lines and the round
  robin over buffered MAC lines are not modelled.
* The retry's timing. The 4-cycle wait, the wait for MSHRs that hold the
  line (the model starts no retry while a fill of the line is in flight) and
  the 1,023-cycle pause are not modelled, nor a dirty MAC line's eviction
  into the second slot while a retry of it waits for its answer.
* The walk-slot turn, the context turn and the write-back slot turn. Each
  page has its own walk slot and MAC-line write-back slot and each line its
  own tree-line write-back slot, so no walk or write-back waits for a slot,
  and the model has no sweep contexts.
* Held lines and replays. A read that asks for the reservation needs only
  its MAC-line fill and not its counter block, so the reservation kept over
  a replay that walks its block is not modelled. At 4 MSHRs a walk of the
  whole path with its MAC line needs every MSHR, and a walk of the owner's
  block could never be admitted while the reservation keeps one free. A
  copy whose fills wait for their counter block fails quiescent in
  that way. In the design the longest walk needs 9 of the 16 (8 levels and
  its MAC line).
* The grant order and the 64-cycle wait. The reservation passes to the other
  page, which is the round robin at two pages, and the claim can be taken at
  any step of a wait in admission, and only in the traffic mode. The claim
  has no check of its own beyond the claimant waiting in admission, and the
  bounds in grants (63 for the reservation, 3 for the claim) are not checked.
* The attacker acting on a line while a read or write of it is outstanding,
  since acting just before or just after the answer reaches the same states.
* The victim rule of the metadata cache. Any line that is not pinned can be
  evicted, a clean one only when a walk or a write needs the room, so the
  safety checks hold for every victim rule that keeps to this. Whether the
  design's own rule lets parked operations make progress is not checked.

After a caught replay the run returns to its start state, because the failure
handling that follows is outside the model. The reads of one walk are
answered together.

The pipeline model leaves out the following.

* Partial writes and their read-modify-write, errors and the attacker.
* The second sweep context and more pages. With one context, the context
  turn of the metadata cache is not modelled.
* The write tracker's release at commit. The model keeps the tracker until
  the line's B, which only the line lock does in the design. No more writes
  are in flight than there are user entries, so the cap on user-write
  entries is never reached.
* A second walk, sweep line or command waiting for an entry of its pool.
  Each internal pool has one entry and each internal client one operation
  at a time. Entries with more than two readers are not modelled either.
* Failing user operations in the metadata mode, and table writes and the
  second overflow in the lock mode. A refusal is chosen when the operation
  arrives and is acted on once the policy is known. A sweep line is dropped
  only after its grant, when the first metadata stage finds its line swept.
* A dropped read still in flight at the grant. The model sends the read
  again only after the dropped one has returned. The line is held from the
  grant on, so this changes no value that the read can return.
* The tree behind the counter block, whose fill comes back after any delay.
* Two outside events in one cycle, and a write landing in memory before its
  B.
* Commands other than one table write. Page initialization and its hold on
  the page, and the fences of the invalidations and of key retirement, are
  not modeled.
* Pages in modes other than counter mode, so a write-once line's written
  state, which the default build keeps in its minor, is not checked.

Results
-------

.. list-table:: Runs of ``make model``
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time on two threads
     - Result
   * - protocol, before the retried write-backs, reservation and claim
     - 3,198,518
     - 11,831,574
     - 118 s
     - pass, every cover point hit
   * - protocol
     - 4,689,333
     - 18,531,852
     - 155, 249, 256 and 221 s
     - pass, all 36 cover points hit
   * - pipeline, with the set-associative lock table
     - 668,382
     - 2,724,164
     - 22 and 25 s
     - pass, all 10 cover points hit
   * - pipeline
     - 832,003
     - 3,645,545
     - 195 s
     - pass, all 17 cover points hit

The runs were made with ``make model`` (and ``make model-protocol`` for the
155 s run) on a machine shared with other jobs, with load averages of 10 to
38 on its 8 cores, so the times of one state space vary by more than half
between runs. Generating and compiling the two verifiers adds about a minute.
The whole target took 2 min 54 s before the extension, and after it 5 min 20 s
with the verifiers generated and 4 min 33 s with them already built. With the
chained lock table it took 7 min 35 s with the verifiers generated, at load
averages of 9 to 12, for the 221 s protocol run and the 195 s pipeline run.
The pipeline run spends 73 s exploring and the rest in the verifier's final
liveness pass, which runs on one thread. The time limit is 900 s a model, so
that a run on a loaded machine is not cut off.
At these sizes the protocol model covers the design review's rows 1, 2, 8,
16 and 17, row 44 for the MSHR kept for the reservation owner and row 46 for
buffered MAC lines that leave at a retried write, and the pipeline model its
rows 4 and 14, the latter with the pools of rule 13 in place of reserved
ways.

Four counterexamples were found, each against a rule in its first form. The
rules above are the fixed ones.

.. list-table:: Counterexamples
   :header-rows: 1

   * - Case
     - Model
     - Failure
   * - ``model_zero_counter_walk_overlap``
     - protocol
     - Two walks created the same never-written node, and the later one
       installed zeros over the node after the other page's write had made it
       dirty.
   * - ``model_block_tag_overtakes_mac_write_back``
     - protocol
     - A masked MAC write was overtaken by the MAC line's own write-back, and
       the counter block's next fetch failed on honest memory.
   * - ``model_sweep_context_reuse``
     - pipeline
     - A second overflow took the sweep context while the sweep's last write
       was still in flight.
   * - ``model_overflow_retry_starves_sweep``
     - pipeline
     - A write refused for an overflow kept winning arbitration, so the read
       that the sweep waited for never got its counter.

To confirm that the checks can fail, each rule in the next table was removed
from a copy of its model, and the copy was run. The copies are not kept.

.. list-table:: Rules removed in copies
   :header-rows: 1

   * - Rule removed
     - Model
     - Check that failed
   * - walk admission waits for writes in flight to its lines (rule 3)
     - protocol
     - integrity error on honest memory
   * - zero-counter walks hold MSHRs (rule 5)
     - protocol
     - stale line accepted
   * - counter advance continues through clean ancestors
     - protocol
     - clean line pinned
   * - parent pinned by a dirty child or a write-back (rule 7)
     - protocol
     - every dirty line has its parent cached
   * - MAC held and merged into an outstanding fill (rule 8)
     - protocol
     - integrity error on honest memory
   * - masked MAC write waits for writes to its MAC line (rule 9)
     - protocol
     - integrity error on honest memory
   * - parent counter bound into the MAC check
     - protocol
     - stale line accepted
   * - own pools for walks, sweep lines and commands (rule 13), with every
       client taking user entries instead
     - pipeline
     - quiescent (liveness)
   * - dropping the data of a user read sent while its operation waits
       (rule 14)
     - pipeline
     - read returns a value other than the last committed one
   * - sweep line holds the line lock (rule 19), with its entry left out of
       the compare
     - pipeline
     - two granted holders of a line
   * - user write marks an unswept line swept (rule 19)
     - pipeline
     - sweep read fails its check
   * - context busy until the last sweep B (rule 20)
     - pipeline
     - second sweep context
   * - refused overflow leaves the pipeline (rule 21)
     - pipeline
     - quiescent (liveness)
   * - other fills leave an MSHR free while the reservation is held
     - protocol
     - reservation owner's mshr is not taken
   * - walks leave an MSHR free while the reservation is held
     - protocol
     - reservation owner's mshr is not taken
   * - a fill of a buffered MAC line takes the buffered MAC
     - protocol
     - mac lines hold the true content
   * - a block MAC that reaches a buffered MAC line frees the entry
     - protocol
     - mac lines hold the true content
   * - a dirty MAC line waits for a retried write of it
     - protocol
     - second write to a mac line in flight

The pipeline model has one such rule behind a constant. With
``EarlyFailRelease`` set, a failing operation frees its entry while it still
waits (rule 13). The run then fails "two granted holders of a line" within
about 10,000 states. A read holds a line, a failing write of the line waits
behind it and frees its entry, and a second read of the line finds no
youngest entry and is granted beside the first. With the ownership and
order checks also removed, the run fails "read returns a value other than
the last committed one" within about 40,000 states. There a write holds the
line, a refused read behind it frees its entry, and a second read is
granted and reads the line before the write lands. The constant is clear in the model that
``make model`` runs and passes, and the runs with it set were made on
copies.
