Formal proofs
=============

The properties that simulation misses most easily are proved on single
units with SymbiYosys: order and data kept through a queue, a register slice
and the read reorder buffer, bounded waiting at an arbiter, identifiers that
are neither lost nor handed out twice, exclusive ownership of a line, and the
per-ID path rule of the front end.

Each proof has a harness (``dv/formal/<unit>/fv_*.sv``) that instantiates
the unit, assumes its input contract, keeps the history that a property needs
in auxiliary registers, and states the properties as immediate assertions.
The RTL is read with ``ANG_SYNTHESIS`` defined, so its own assertion macros
are empty in the proofs and are checked only in simulation.

The same properties are written a second time as concurrent assertions, with
implications, sequences and local variables, in a small testbench per unit
(``dv/formal/<unit>/tb_*.sv``). The testbench drives the unit with random
stimulus that keeps to the same contract and runs in the simulator with the
unit's own assertions enabled. It fails when an assertion fails, and also
when its stimulus did not reach the cases that matter (a full queue, a table
without a free entry, a write that waits).

Running
-------

``make formal`` runs every proof, two at a time, and prints one line per
proof with its status and run time. Only a final ``PASS`` from SymbiYosys
counts. A failed or undecided proof, an error, a missing status and a run
past 600 seconds (``FORMAL_TIMEOUT``) all fail the target. ``make
formal-<proof>`` runs one proof. Work folders and logs are placed in
``$(BUILD_DIR)/formal``.

``make formal-sim`` runs each testbench at seeds 1 and 2 (``FORMAL_SEEDS``)
and prints one line per run. A run passes on a clean exit together with its
``TEST PASSED`` line.

Units whose sizes come from a package (``ang_front_order``,
``ang_tracker_lock`` and ``ang_tracker_rob``) are proved on a copy of the
sources in the work folder, with the package constants set to the sizes
below. The target fails if a constant is not found in its package. The
testbenches run at the shipped sizes.

Proofs
------

Every proof was run with ``make formal`` and passed. Each property also has
a cover task, which passed, that reaches the case the property is about.

.. list-table::
   :header-rows: 1
   :widths: 30 13 19 13 13 6 16

   * - Property
     - Unit
     - Size
     - Engine
     - Kind
     - Result
     - Target
   * - Two tracked entries leave once each, in push order, with their data.
       The count matches the entries held, ready is low only when full and
       valid only when not empty, so nothing overflows or underflows
     - ``ang_fifo``
     - ``Width`` 2, ``Depth`` 4
     - abc pdr
     - unbounded
     - pass
     - ``formal-fifo-depth4``
   * - The same, with a depth that is not a power of two
     - ``ang_fifo``
     - ``Width`` 2, ``Depth`` 3
     - abc pdr
     - unbounded
     - pass
     - ``formal-fifo-depth3``
   * - Two tracked entries leave once each, in order, with their data. At
       most two entries are held, ready is high exactly while one is free,
       valid exactly while one is held, and an offer stays with its data
       until it is taken
     - ``ang_skid``
     - ``Width`` 2
     - abc pdr
     - unbounded
     - pass
     - ``formal-skid``
   * - At most one grant, only to a requester, a grant whenever any request
       is up, and an index that matches the grant. A request that stays up
       sees at most ``Num`` - 1 accepted grants to others before its own
     - ``ang_rr_arb``
     - ``Num`` 4
     - abc pdr
     - unbounded
     - pass
     - ``formal-rr-arb-num4``
   * - The same, with a mask that wraps at a count that is not a power of
       two
     - ``ang_rr_arb``
     - ``Num`` 3
     - abc pdr
     - unbounded
     - pass
     - ``formal-rr-arb-num3``
   * - At most one grant, only to a requester, and a grant whenever any
       request is up. A bypass or data request that stays up sees at most 2
       accepted grants to others before its own, and a metadata or
       re-encryption request at most 33, with any share and with the share
       changing. The capped class granted last is not granted while the other
       one requests, so a capped class sees the other granted at most once
       while it waits. No capped grant is made while a bypass or data request
       waits and the share of such grants is among the last 15
     - ``ang_mem_arb``
     - as shipped
     - abc pdr
     - unbounded
     - pass
     - ``formal-mem-arb``
   * - The head is never an ID that is out. The head is empty only while
       every ID is out or came back in the previous cycle, so no ID is lost.
       A freed ID returns the tag given at its allocation
     - ``ang_mem_id_pool``
     - 96 IDs, as shipped
     - smtbmc yices
     - unbounded, k-induction, k = 3
     - pass
     - ``formal-mem-id-pool``
   * - An ID with responses outstanding on one path is never accepted on
       another. It is accepted on its own path while its count has room, and
       an ID with nothing outstanding waits only for a free entry. Its entry
       counts exactly the responses not yet released, and one entry at most
       holds it
     - ``ang_front_order``
     - 8 entries, 3-bit counts, 16 IDs
     - smtbmc yices
     - unbounded, k-induction, k = 2
     - pass
     - ``formal-front-order``
   * - Of two holders of one line that were told they hold it, both are
       readers of one shared entry. An entry holds its line only once the
       entry taken before it on the line is gone, and a waiting entry is
       granted as that entry frees. No entry leaks, each keeps its line,
       each pool shows room exactly while it has a free entry, user writes
       leave an entry for every user read, and every answer of the table
       (entry, join and wait) is the reference answer
     - ``ang_tracker_lock``
     - 5 entries (4 user and 1 command, no walk or sweep entries), 2 user
       reads, 4 release ports, 2 lines
     - smtbmc yices
     - unbounded, k-induction, k = 1
     - pass
     - ``formal-tracker-lock``
   * - Read lines of one AXI ID leave in allocation order, each once and only
       when complete. Each carries the ID, beat count and last flag it was
       allocated with and the data, response and poison it completed with,
       whether it leaves straight from the lanes, from the data store or
       from the held output register
     - ``ang_tracker_rob``
     - 2 entries, 8-bit data, 4 IDs
     - abc pdr
     - unbounded
     - pass
     - ``formal-tracker-rob``

The cover tasks are ``formal-fifo-cover``, ``formal-skid-cover``,
``formal-rr-arb-cover``, ``formal-mem-arb-cover``, ``formal-mem-id-pool-cover``,
``formal-front-order-cover``, ``formal-tracker-lock-cover`` and
``formal-tracker-rob-cover``. They are bounded searches of 10 to 14 cycles
from reset, except ``formal-mem-arb-cover``, which searches 40 cycles and
reaches a wait of 33 grants for both capped classes at cycle 37, so that
bound is exact.

On the RTL of revision ``e174dc3``, run one proof at a time (``make formal
FORMAL_JOBS=1``) on a machine shared with other jobs, ``make formal`` took
3 minutes 34 seconds for all 28 proofs and cover tasks, and ``make
formal-sim`` 34 seconds for its 20 runs, every one of which passed. The MSHR
proof was the longest, at 76 seconds, then the lock proof at 23 seconds, the
walk admission cover task at 22 seconds and the park and reorder-buffer
proofs at 19 and 18 seconds. The held-line proof of the last stage took
4 seconds. The lock proof of the fully associative table takes about
60 seconds and its cover task 3 seconds (``make formal-tracker-lock
formal-tracker-lock-cover``, run alone on a loaded machine).

Assumptions
-----------

Each harness assumes only what the unit's users guarantee.

=====================  =========================================================
unit                   assumed
=====================  =========================================================
``ang_fifo``           nothing beyond reset in the first cycle
``ang_skid``           nothing beyond reset in the first cycle
``ang_rr_arb``         nothing beyond reset in the first cycle
``ang_mem_arb``        nothing beyond reset in the first cycle
``ang_mem_id_pool``    an allocation only while the head is valid, and a free
                       only of an ID that is out, as the memory returns B IDs
``ang_front_order``    a commit only when the check passed, and a release only
                       for an ID with responses not yet released
``ang_tracker_lock``   a release only of an entry that a holder was told it
                       holds, and by no more holders than the entry has, an
                       insertion only with room in its pool (and under the
                       write cap for a user write), and no more user read
                       holders than user read trackers
``ang_tracker_rob``    an allocation only at a free head, a completion either
                       a cycle after its notice or without one, one completion
                       per allocated line, and zero data with a zero completion
=====================  =========================================================

The lock harness also keeps the holders of every entry as the trackers see
them, the youngest entry of each line and the entry that each entry waits
for, and computes its own answer for every operation. Ownership and order
are stated against that reference.

Not proved
----------

* The proofs of ``ang_front_order`` and ``ang_tracker_lock`` run at the sizes
  above, not at the shipped 32 and 256 entries. The logic is the same for
  every entry, but larger sizes were not proved. At the shipped size the
  order proof did not finish in 200 seconds, and the lock proof at 6 or 8
  entries ran past 10 minutes.
* The reorder buffer is proved with two entries, which holds a chain of two
  lines of one ID. With three entries abc pdr did not finish in 400 seconds,
  also with 2-bit IDs. The testbench runs it at the shipped 96 entries.
* IDs in the order proof are limited to 16 values, IDs in the reorder buffer
  proof to 4 and lines in the lock proof to 2. The units only compare
  them for equality. With full-width IDs and four entries, a bounded search
  of 12 cycles of the order proof did not finish in 200 seconds.
* The arbiter bound counts accepted grants, not cycles. A request waits for
  as long as the arbiter's user holds back its accepts.
* ``ang_mem_id_pool`` hands out the lowest free ID, so a given ID can wait as
  long as lower IDs keep returning. Any free ID serves, so no fairness is
  claimed.
* The reorder buffer proof covers the order of protected read lines inside
  the tracker. That R beats and B responses of an ID leave in acceptance
  order across the whole front end, with bypass and refused bursts, is
  checked by the top-level tests, not proved.
* The contract of the tracker towards the lock (staging, releases and wait
  bits) is assumed above and not proved on ``ang_tracker``. The tracker as a
  whole, the metadata cache apart from its MSHR file, the tree walk apart
  from its admission, and re-encryption are too large for proofs at unit
  level and are covered by simulation.
* The RTL's own concurrent assertions are not part of the proofs, because the
  formal front end reads no implications or sequences. They run in the
  testbenches of ``make formal-sim``.

Metadata-cache MSHRs
--------------------

The 16 MSHRs of ``ang_mcache_mshr`` hold the lines of verify walks and
MAC-line fills. A fill must not be lost or fetched twice, and a walk must
never be admitted with fewer free MSHRs than lines it misses, because the
MSHR file gives a line that finds no free entry the index of entry 0 without
refusing the walk. The file itself admits a walk whenever no single fill is
taken in the same cycle. The room check and the check against lines in
flight are made by the walk engine (``ang_tree_walk``), so the rule is
proved in two parts: the MSHR file under the contract of its users, and the
admission in the walk engine.

Both proofs run on a copy of the sources with the constants of
``ang_tree_pkg`` set to the sizes below, as for the order table. Line
identities are narrowed through the page index width, which the units only
compare for equality.

.. list-table::
   :header-rows: 1
   :widths: 30 13 19 13 13 6 16

   * - Property
     - Unit
     - Size
     - Engine
     - Kind
     - Result
     - Target
   * - A fill takes a free entry, and a walk takes a different free entry for
       each of its lines, never one that is blocked for parked operations.
       Entries are held exactly as their users were told, with the line and
       walk given at allocation, until they are released, no two hold the
       same line, and a lookup finds the entry of its line.
       The free count and the fill ready match the entries neither held nor
       blocked
     - ``ang_mcache_mshr``
     - 8 MSHRs, 4 walk lines, 2 walks, 7-bit line identities
     - abc pdr
     - unbounded
     - pass
     - ``formal-mcache-mshr``
   * - An entry is offered to memory exactly while it needs a read and never
       while its read is out. It is done once its read has returned without
       error, or at once when allocated as zero, and failed after a second
       error response. A fetched line reads back as it arrived, and a pass
       after an error response is flagged as a retry
     - ``ang_mcache_mshr``
     - as above
     - abc pdr
     - unbounded
     - pass
     - ``formal-mcache-mshr``
   * - A walk is admitted only in its admission phase and while the MSHR file
       is ready, with exactly the lines of its missing path: the levels from
       its first miss up to the one below its cached parent (or the top
       level under the root), and the MAC line when the parent counter is
       not zero. Their number is at most the free count, none has an MSHR or
       a write-back slot, none is asked twice, and the lines under a zero
       counter are marked zero
     - ``ang_tree_walk``
     - 2 walk slots, 4 MSHRs, 9 walk lines as shipped, 4-bit page indexes
     - abc pdr
     - unbounded
     - pass
     - ``formal-tree-walk-admit``

The cover tasks ``formal-mcache-mshr-cover`` and
``formal-tree-walk-admit-cover`` are bounded searches of 12 cycles. They
reach a walk of three or more lines, a second error response while no entry
is available, and a walk refused while the MSHR file is ready.

Both proofs were also run against planted faults in copies of the RTL and
failed on every one: a walk taken beside a single fill, a read left to be
issued again, a wrong rank in the walk's entry choice, a release of a free
entry that is being allocated, the retry decision inverted, a lookup that
matches free entries, a zero line that is read, and a wrong free count for
the MSHR file, and for the admission a walk admitted without the room check
and one admitted over a line that has an MSHR.

The harnesses assume the following.

=====================  =========================================================
unit                   assumed
=====================  =========================================================
``ang_mcache_mshr``    a single fill only while ready and only of a line that no
                       entry holds, a walk only with distinct lines that no
                       entry holds, at most as many as the free count and only
                       for a walk slot that holds no entry, each read answered
                       once by memory, and the release of a walk and the
                       release of a single fill only when every read of the
                       entries concerned has returned
``ang_tree_walk``      a walk started only in the slot that the walk engine
                       offers. The MSHR state, write-backs, pipeline results,
                       blocking and memory are left free
=====================  =========================================================

The testbench of the walk engine (``tb_tree_walk_admit``) runs it against
the MSHR file at the shipped sizes, with a model of the pipeline, the tag
unit and memory, and checks the admission properties there together with
the MSHR file's assumptions that concern the walk engine: an admitted slot
holds no entry, a walk is released only when all its reads have returned,
and a single release only frees a finished fill. The testbench of the MSHR
file (``tb_mcache_mshr``) runs it alone at the shipped 16 entries. Both fail
when their stimulus has not reached a full MSHR file, large walks, retries
and walks refused for room.

The following are not proved:

* The sizes above are smaller than the shipped 16 MSHRs and 4 walk slots. At
  the shipped sizes the admission proof, run on the RTL before the held
  lines were added, did not finish: smtbmc with yices timed out at 600
  seconds in its first induction step, and abc pdr was stopped after about
  eight minutes with one property still open.
* That an admitted walk slot holds no MSHR and that releases wait for every
  read are checked in simulation, not proved. That a single fill is
  allocated only for a line that no entry holds is checked only by the MSHR
  file's own assertion ``mshr_fill_line_unique`` where the whole unit is
  simulated, because neither testbench here contains the pipeline, which
  joins reads to a fill already in flight.
* A walk that is refused waits without bound. No progress is claimed, as
  the free count only rises when other walks and fills finish.

Held lines
----------

A line that a walk or a MAC-line fill brings in for parked operations must
stay cached until each operation that the walk or fill woke has replayed,
or two installs can take the same way in turn for ever (Unit interfaces,
ang_mcache, Held lines). The rule rests on five links, each proved on its
own unit with the other units' signals left free:

#. The park (``ang_tree_park``) marks an operation that a walk or fill wakes
   while that walk or fill holds its line, and keeps the walk slot or MSHR
   blocked until the operation's replay has come back.
#. A blocked walk slot (``ang_tree_walk``) is not offered for a new walk,
   and keeps its held block, its way and its page.
#. The hold table (``ang_tree_hold``) reports the held way on every lookup
   of the line's set: a walk's block while the walk holds it, and a fill's
   block and MAC line while the MSHR is busy or blocked.
#. The stage-1 lookup (``ang_tree_pipe_lookup``) offers a held way as the
   victim of an install or fill only when no way can be taken. An eviction
   names its own way.
#. The last pipeline stage (``ang_tree_exec``, with its modules
   ``ang_tree_exec_ctr``, ``ang_tree_exec_node`` and ``ang_tree_exec_mac``)
   never installs over, evicts, drops or retags a
   valid line in a way that is reported held, in either bank. A hold that
   starts while an install moves from stage 1 to stage 3 is caught here.

.. list-table::
   :header-rows: 1
   :widths: 30 13 19 13 13 6 16

   * - Property
     - Unit
     - Size
     - Engine
     - Kind
     - Result
     - Target
   * - An operation woken by a walk or fill that holds its line keeps that
       walk slot or MSHR blocked until its next update, and an MSHR that an
       operation waits for is blocked as well. The replay carries the
       matching hold flags, and nothing is blocked while no operation is
       parked
     - ``ang_tree_park``
     - 4 entries, 2 walk slots, 4 MSHRs
     - abc pdr
     - unbounded
     - pass
     - ``formal-tree-park-hold``
   * - A blocked slot is never offered for a walk, and a slot whose hold was
       active stays held with the same way and page while it is blocked
     - ``ang_tree_walk``
     - as the admission proof
     - abc pdr
     - unbounded
     - pass
     - ``formal-tree-walk-admit``
   * - A walk that waits for the install token in its pin phase sees at most
       one grant of the token to the other walk slot before its own
       (``walk_token_turn_bound`` at 2 slots)
     - ``ang_tree_walk``
     - as the admission proof
     - abc pdr
     - unbounded
     - pass
     - ``formal-tree-walk-admit``
   * - A walk's held block is reported held on every tree lookup of its set.
       A fill's block and MAC line are reported held from the fill's
       allocation and install while its MSHR is busy or blocked, and the
       park is told that the MSHR holds its line
     - ``ang_tree_hold``
     - 2 sets, 2 walk slots, 4 MSHRs
     - abc pdr
     - unbounded
     - pass
     - ``formal-tree-hold-ways``
   * - The victim of an install or fill is an empty way whenever one is
       there, and otherwise a way that is neither held nor a parent (tree)
       or filling (MAC) whenever one is there
     - ``ang_tree_pipe_lookup``
     - 2 sets of 8 ways
     - abc pdr
     - unbounded
     - pass
     - ``formal-tree-lookup-hold``
   * - A valid line in a held way is never installed over, invalidated or
       given another tag, in the tree bank and in the MAC bank
     - ``ang_tree_exec`` and its three modules
     - 2 sets of 8 ways, other sizes as for the park
     - abc pdr
     - unbounded
     - pass
     - ``formal-tree-exec-hold``

The park harness follows one parked entry at a time, chosen freely, and
states its wake-ups as the unit contract gives them. It assumes that the
pipeline takes only a free entry and sends one update for each operation in
flight (taken or replayed), naming a wait when it parks it, and that an
update keeps its walk's hold only when it parks the operation to wait for
any event, as the last stage sends it for a read that finds no MSHR. The
MSHR owners are free inputs, so the hold is kept or dropped in every way
they allow. The walk harness assumes that a walk starts only in the slot
that the walk engine offers, and leaves the kept-hold input of admission
free. The
hold harness assumes that a fill installs its MAC line only while its MSHR
is busy. The lookup and exec proofs assume nothing, as those units have no
state. The cover tasks ``formal-tree-park-hold-cover``,
``formal-tree-hold-ways-cover``, ``formal-tree-lookup-hold-cover`` and
``formal-tree-exec-hold-cover`` reach a replay with a held block, a fill's
lines held by a blocked MSHR alone, an install into a set with held ways,
and installs beside held ways in both banks.

The last stage selects by operation kind among its three modules: counter
operations of user requests in ``ang_tree_exec_ctr``, installs, drops and
evictions of tree lines in ``ang_tree_exec_node``, and stores and fills of
MAC lines in ``ang_tree_exec_mac``. The proof instantiates the whole stage
and states the properties on the stage's line and tag write ports, which
carry the writes of all three. The MAC module is not proved alone, because
the held check of its victim is made in the stage, which offers the module a
victim only when the way is free, or clean or dirty and not held. The
failed-write-back data and fields are left free.

The proofs failed on each planted fault: a mark not set when an update
wakes its operation at once, a fill's mark not set in place, an MSHR wait
that does not block, a blocked slot offered for a walk, a fill's block
released while its MSHR is only blocked, an install not reported to the
park, the held check left out of the lookup's clean tree ways or dirty MAC
ways, the held check left out of the last stage's clean victim, dirty
MAC victim or drop, and a MAC-line install that writes the new tag into the
looked-up way instead of the victim. On the RTL with the separate MAC-line
module, the last stage's proof was run again against six faults: the held
check left out of the clean and dirty victims of each bank and of the drop,
and the retag above. It failed on each.

The testbench ``tb_tree_hold`` runs the park and the hold table at their
shipped sizes under the same contracts. It drives the stage-1 lookup and the
last pipeline stage, its modules included, with random inputs, so the
assertions of those units, which state their pipeline contract, are turned
off there. It offers the last stage a held victim in half of the installs.
The walk engine's properties run in ``tb_tree_walk_admit`` with random
blocking. The rule through the whole unit is left to the tree unit tests
(tree-livelock), which are not part of ``make formal-sim``.

The following are not proved:

* The links are proved apart. That ``ang_tree`` connects them as the proofs
  assume (the walk's hold into the park and the hold table, the held ways
  of the stage-3 set into the last stage, and the fill's block and install
  at the right set, way and MSHR) is not proved. The park is given the
  walk's hold bit and the hold table its active hold. The two differ only
  while a slot is idle and not blocked, when no operation can be woken by
  that slot. This was reasoned from the RTL, not proved.
* The bound of three walks and fills that an operation waits for in a row
  is checked only by the assertion ``park_miss_bound`` in simulation. The
  park testbench keeps to that bound in its stimulus, so it does not test
  it.
* That a hold ends, and that the woken operation finds its line at its
  replay (``exec_held_block_hit`` and ``exec_held_mac_hit``), are not proved.

Turns of the park
-----------------

The park harness also follows the three turns of the park (the MSHR
reservation, the walk-slot turn and the context turn) for the watched entry.
The turn registers are read from the unit, and the update contract is
extended so that an update asks for a turn only when it parks the operation
again (for any event, or for a context). The harness keeps an ask for the
MSHR reservation across updates that do not finish the entry or park it on a
fill, and an ask for the context turn until the entry finishes, as the unit
does, so the bound of grants to others covers replays that miss the counter
block.

.. list-table::
   :header-rows: 1
   :widths: 36 13 19 13 13 6

   * - Property
     - Unit
     - Size
     - Engine
     - Kind
     - Result
   * - The owner of each turn is a parked entry that asked for it, and the
       MSHR reservation stays with its owner until an update of the owner
       finishes it or parks it on a fill
     - ``ang_tree_park``
     - 4 entries, 2 walk slots, 4 MSHRs
     - abc pdr
     - unbounded
     - pass
   * - An entry that keeps asking sees at most 3 (ParkDepth - 1) grants of
       each turn to other entries
     - ``ang_tree_park``
     - as above
     - abc pdr
     - unbounded
     - pass
   * - Other reads may allocate a fill only while two MSHRs are free and
       other operations may start a walk only while two slots are free,
       whenever a turn is held
     - ``ang_tree_park``
     - as above
     - abc pdr
     - unbounded
     - pass

These run in ``formal-tree-park-hold``, and ``formal-tree-park-hold-cover``
reaches an owner woken by a free MSHR or walk slot alone and two grants to
others while the watched entry waits. ``tb_tree_hold`` checks the same rules
as concurrent assertions at the shipped 64 entries, with the MSHR kept free
for the owner as the pipeline keeps it. Its runs granted the reservation
about 330 times but never reached the full turn of 63 grants ahead of one
entry. The following are not proved:

* That an available MSHR stays available until the owner replays
  (``park_reserve_kept``) needs the pipeline, the walk engine and the MSHR
  file together, and is checked only in simulation.
* The admission claim of the walk engine (``walk_claim_room``,
  ``walk_claim_bound``) has no proof of its own. The walk admission proof
  still holds with it, and the claim is checked by its assertions in the
  tree unit tests, the top-level tests and the walk admission testbench,
  whose fills keep the claimant's room.
* The 116-cycle turn of a replay at the issue stage
  (``issue_replay_turn_bound``) and the retried write-backs of buffered MAC
  lines have no proof. They are checked by their assertions in the tree unit
  tests and the top-level tests.

Round-robin owners
------------------

The walk-slot and context turns, the write-back slot turn and the MAC-line
slot claim are instances of ``ang_tree_owner``, which is proved on its own in
the configuration of each. The harness leaves asks, updates and active
requesters free, except that an ask from outside (the park's turns) lasts
until an update ends it, as the park keeps it. It keeps its own model of the
needs, of their waits and of a round robin that looks first after the
requester granted last.

.. list-table::
   :header-rows: 1
   :widths: 30 13 19 13 13 6 16

   * - Property
     - Unit
     - Size
     - Engine
     - Kind
     - Result
     - Target
   * - One owner at a time, which keeps the turn while its need lasts and
       has given it up in the cycle after its need ends. The owner asks, and
       is below ``Num``. After a cycle without an owner, the turn is held
       exactly when the requester that the round robin picks asked in that
       cycle, its need did not end and, without ``GrantUpdated``, it was not
       updated, and the owner is that requester. A requester that keeps
       asking sees at most ``Num`` - 1 grants to others
     - ``ang_tree_owner``
     - ``Num`` 4, asks from outside, ``GrantUpdated`` 0
     - abc pdr
     - unbounded
     - pass
     - ``formal-tree-owner-turn``
   * - The same
     - ``ang_tree_owner``
     - ``Num`` 4, needs kept from updates
     - abc pdr
     - unbounded
     - pass
     - ``formal-tree-owner-wb``
   * - The same, where a need asks once it has lasted ``Wait`` cycles after
       its first
     - ``ang_tree_owner``
     - ``Num`` 3, needs kept from updates, ``Wait`` 3
     - abc pdr
     - unbounded
     - pass
     - ``formal-tree-owner-claim``

The cover tasks ``formal-tree-owner-turn-cover`` and
``formal-tree-owner-wb-cover`` (bounded searches of 16 cycles) and
``formal-tree-owner-claim-cover`` (24 cycles) reach a release by an update
and by a requester that is no longer active, a grant held back because the
picked requester's need ends or it is updated, and every requester granted
after the most grants to others. That is 3 at ``Num`` 4. With the wait it
is 1, because an owner that gave up the claim asks again only after the
wait, and the claim proof also passed with its bound lowered to 1. Run two
at a time, the proofs took 3, 3 and 21 seconds and the cover tasks 3, 7 and
5 seconds. Three faults planted in copies of the RTL, a grant to
an entry updated in the same cycle, a release missed in a cycle with any
update, and a round-robin pointer that stays after a grant to requester 0,
failed the proof of the park turn (the first) and of the write-back turn
(the other two).

The testbench ``tb_tree_owner`` runs the four users' configurations at their
shipped sizes (64 park entries, 4 walk slots, and 10 allocators with a wait
of 256 cycles) for 50,000 cycles. It checks the same properties as concurrent
assertions, the bounded wait as a sequence of ``Num`` grants to others that
must not complete while the requester asks. It fails unless the park turn
reached 63 grants to others before a grant at least 20 times, the
write-back turn 2 at least 20 times, and the MAC-line claim 8 at least
10 times. At seeds 1 and 2 these were about 2,000, 400 and 20, from about
7,600, 5,100 and 130 grants. The three planted faults also failed it.

The following are not proved:

* The sizes are smaller than the shipped 64 park entries, 10 allocators and
  256 cycles of wait. The logic is the same for every requester and every
  cycle of the wait.
* The bound counts grants, not cycles. How long an owner holds its turn
  depends on its users and is covered by the assertions named in Unit
  interfaces for each turn.
