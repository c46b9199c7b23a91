Unit interfaces
===============

Units exchange packed structs from ``ang_pkg`` over valid/ready channels. A
channel named ``x`` has ``x_valid``, ``x_ready`` and the payload ``x``. The
payload is stable and valid stays asserted until the handshake. A channel
without ready is a fixed-latency result that the receiver must take in the
cycle it is valid. Byte ``k`` of a line, block or key is held in bits
``8k+7:8k`` everywhere, as on the AXI data bus.

ang_front
---------

The front is the AXI4 subordinate port. It decodes every burst against the
protected range, sends bypass bursts to ``ang_mem``, splits protected bursts
into line operations for ``ang_tracker``, refuses the rest, and merges the
three kinds of response back onto ``s_axi`` in per-ID order.

=======================================  =========  ==================================================
group                                    direction  peer and use
=======================================  =========  ==================================================
``s_aw``, ``s_w``, ``s_ar``              in         ``s_axi`` requests and write data
``s_b``, ``s_r``                         out        ``s_axi`` responses, ``s_r_poison_o`` on RUSER
``byp_ar``, ``byp_aw``, ``byp_w``        out        ``ang_mem``, bypass requests and data
``byp_r``, ``byp_b``                     in         ``ang_mem``, bypass responses
``rd_line``, ``wr_line``, ``wr_beat``    out        ``ang_tracker``, protected line operations and data
``prot_r``, ``prot_b``                   in         ``ang_tracker``, protected responses in ID order
``cfg_i``                                in         ``ang_regs``, range, bases and epoch
``epoch_busy_o``                         out        ``ang_regs``, requests of each epoch not yet handed on
=======================================  =========  ==================================================

AR and AW each pass a decode and a register slice, and the order table
checks the registered request in the next cycle. A protected burst hands its
first line operation on in that cycle and one more in each following cycle.
W beats enter their own register slice once the AW of their burst has been
accepted, and leave in AW order through the routing queue.

R merges protected lines, bypass beats and refused bursts into a two-slot
output buffer. Protected lines take turns with the other two sources, and
bypass beats and refused bursts take turns between themselves, so under full
load a protected line goes every other time. The turn is decided before
``prot_r_valid_i`` is known, because that valid comes from the last cipher
round late in the cycle. A source is taken while the second slot is empty. The
taken entry goes to the first slot if that slot is empty or sends its last
beat in the same cycle, so the buffer adds no cycle and carries one beat a
cycle. Otherwise it waits in the second slot. A protected line that loses
arbitration waits in a spare register of its own, because ``prot_r_ready_o``
is a flop that promises room for one line. A bypass beat that loses waits
likewise in a spare of its own behind ``byp_r_ready_o``. B takes ``prot_b`` and ``byp_b``
through register slices and merges them with refused writes into one output
register. The merge keeps no order between its sources, because the
order table lets an ID have responses outstanding on one path only.

Every ``s_axi`` input ends in a register of the front before it can reach
another unit, and no ready or valid toward ``ang_mem`` or ``ang_tracker``
depends on ``s_axi_rready_i`` or ``s_axi_bready_i``. These readies steer
entries inside the output registers only. Every ready of the front toward
a unit is a flop.

ang_tracker
-----------

The unit holds 112 trackers: 64 user reads, 8 internal reads, 32 user writes
and 8 internal writes. A tracker holds one line, with its line lock and, for
a user read, a reorder-buffer slot, from its allocation until the line's last
step. A keystream neither takes nor frees either, but a line that waits for
its keystream keeps both.

=================================  =========  =============================================================
group                              direction  peer and use
=================================  =========  =============================================================
``rd_line``, ``wr_line``           in         ``ang_front``, protected line operations
``wr_beat``                        in         ``ang_front``, write data in ``s_axi`` W order
``prot_r``, ``prot_b``             out        ``ang_front``, responses in AXI ID order
``pol_req``/``pol_rsp``            out/in     ``ang_policy``, page policy of a line
``walk_req``/``walk_rsp``          in/out     ``ang_policy``, table line reads
``cmd_req``/``cmd_rsp``            in/out     ``ang_regs``, command and table line operations
``sweep_req``/``sweep_rsp``        in/out     ``ang_reenc``, one swept line each
``init_hold_*``, ``epoch_busy_o``  in/out     ``ang_regs``, page initialization and key retirement
``contained_i``                    in         ``ang_err``, contained key IDs
``lane_*``                         out/in     ``ang_aes`` data lanes
``pad_req``/``pad_rsp``            out/in     pad lane, through ``ang_crypto_share``
``mac_req``/``mac_rsp``            out/in     ``ang_mac``, through ``ang_crypto_share``
``ctr_req``/``ctr_rsp``            out/in     ``ang_tree``, counter operations (idle without the tree)
``mac_store``                      out        ``ang_tree``, a committed line's MAC
``data_*``, ``reenc_*``            out/in     ``ang_mem``, data and re-encryption classes
``meta_rd_*``, ``meta_wr_*``       out/in     ``ang_mem``, MAC lines of the minimal build
``err_event``                      out        ``ang_err``, failed lines
``retry_pass_o``                   out        ``ang_err``, one pulse for each line that passed on its retry
=================================  =========  =============================================================

A line read on ``data_*`` or ``reenc_*`` carries the tracker index as its tag,
so a tracker is not freed while its read is outstanding (assertion
``entry_free_read_idle`` in ``ang_tracker_entry_next``). A sweep line whose CtrRead
finds the line already swept rewrites nothing. It sends no read from then on,
waits for a read that has already left, and leaves as a drop without a fault.

Line reads leave on ``data_rd_req`` from a register that the read pick loads
from the trackers' registered requests. A loaded read is shown only
while its tracker still asks for it, and once shown it stays until its
handshake. The read of a tracker that starts while that register is empty
goes out from its holding register in the cycle it starts, so a new read
takes no extra cycle. A read that was deferred or is sent again leaves one
cycle after its request at the earliest.

Counter operations leave on ``ctr_req`` from a register in the same way. The
counter pick loads the tracker index from the trackers' registered requests,
and the request's fields are read from that tracker while the register holds
it. A loaded operation is shown only while its tracker still asks for it,
and once shown it stays until its handshake (assertions
``ops_ctr_shown_holds`` and ``ops_ctr_shown_requested``). Every counter
operation therefore leaves one cycle after its request at the earliest, and
one can leave in every cycle.

The counter pick takes the oldest requesting tracker in the order in which
trackers were claimed at the intake. An age matrix (``ang_tracker_age``)
keeps one bit for each pair of trackers and is updated by every claim, and
the oldest requester is found from registered state in the cycle before the
register loads it. Operations in the holding registers have no lock yet and
make no counter request. Two limits keep the tree's counter port from filling with
user operations:

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
     - Rule
   * - ``CtrFlightLimit``
     - 24
     - User operations from ``ctr_req`` handshake to counter response,
       together with one loaded in the register. At the limit only internal
       operations are picked.
   * - ``CtrWaitLimit``
     - 8
     - While more user operations than this wait for their counter, the
       intake takes no new user read (``ctr_crowded``), so walks and
       commands still get trackers and the waiting operations drain oldest
       first. A user write is held only while a user read waits at the
       intake, so no write is taken ahead of a held read.
       The hold is lifted while a sweep line is offered or waits in its
       holding register, because accesses to a page under sweep are served
       against the sweep pointer rather than held for the sweep.

A write is not held while no read waits, because its W beats are taken
only once its line has a tracker. Held writes stop the front's W routing,
and with it every bypass AW queued behind them, so bypass writes would wait
for the counter port of protected writes.

The values come from the tests. The wait limit sets how many user
operations queue behind the counter port, and so the slowest request's
wait under MAC-line write-back pressure (Known issues). The flight limit
must leave the tree enough user operations to keep its 16 MSHRs busy
(``test-top-mshr-starve-default``), and a higher one lengthens the wait of
the failing write-backs. With 24 and 8 the streams of
``test-top-counter-perf`` deliver 0.710 beats per cycle. The assertions
``ops_ctr_pick_in_claim_order`` (checked against claim times kept apart
from the matrix), ``ops_ctr_pass_max`` (a waiting request that may be
picked is passed over at most 333 times, three requests of each of the 111
other trackers), ``ops_ctr_ops_max`` (at most 24 user operations in the
tree), ``tracker_crowded_holds_reads`` and
``tracker_crowded_holds_writes_behind_reads`` (no user read, and no user
write while a read waits, taken during the hold) hold these rules in
simulation.

Intake
~~~~~~

The intake takes one line operation a cycle, round robin over five sources:
user reads, user writes, walks, commands and sweep lines. An operation is
taken only when a tracker of its kind is free and its holding register is
free or leaving. Internal operations have one tracker reserved for each
client and share the rest. A walk is always taken as a table line read, and
the operation, data and strobes of ``walk_req`` are ignored (assertion
``intake_walk_reads_only``). A taken operation waits in its holding register
until it enters the lock table (Line locks). User operations, walks and
commands, and sweep lines have a holding register each, so a user write at
its cap never holds back a walk or a command, and a sweep line waiting for a
sweep entry holds back only the sweep lines behind it. While ``ctr_crowded`` is asserted and no
sweep line is offered, no user read is taken, and no user write while a
user read waits.

A write line enters a two-entry acceptance register on its ``wr_line``
handshake and is offered to the arbiter from there, one cycle later at the
earliest. ``wr_line_ready_o`` is therefore driven from a register, and it can
be asserted while no write tracker is free. A read line goes to the arbiter
in the cycle of its handshake, because a register there would add a cycle to
the first read beat. A read line that the arbiter does not take waits in a
two-entry register beside the port, so ``rd_line_ready_o`` is driven from a
register as well.

While ``init_hold_valid_i`` is asserted, an operation of the current epoch to
page ``init_hold_page_i`` is not taken. It waits in its own source (the
front, the acceptance register or the walker), never in a holding register,
where it could keep out an older write or the command's own zero fills.
Commands and sweep lines are never held back, because the command waits for
them. Lines in the acceptance and holding registers count in
``epoch_busy_o``.
The page is compared against a copy of ``init_hold_page_i`` taken a cycle
earlier, so the page must be stable from the cycle before the hold rises
until it falls (assertion ``tracker_hold_page_stable``).

A tracker released while its pool has no free tracker is offered to the
intake in the next cycle, ahead of the pool's registered free list (assertion
``alloc_no_head_none_free``).

Line locks
~~~~~~~~~~

The lock table (``ang_tracker_lock``) has 256 entries, and each holds the
full index of one line in flops. A committed write carries its entry as its
memory write tag and keeps it until its last ``m_axi`` B, so the entry index
is 8 bits wide, and the records of committed lines in ``ang_tracker_crypto``,
``ang_tracker_tag`` and ``ang_tracker_sweep_store`` are kept by entry. A read
keeps its entry while memory holds its line. The entries form four pools by
index.

==========  =======  ==========  ====================  =====================
pool        entries  index       taken by              parameter
==========  =======  ==========  ====================  =====================
user        184      0 to 183    user reads and writes ``LockUserEntries``
walk        8        184 to 191  walks                 ``LockWalkEntries``
sweep       32       192 to 223  sweep lines           ``LockSweepEntries``
command     32       224 to 255  commands              ``LockCmdEntries``
==========  =======  ==========  ====================  =====================

User writes may hold at most 120 user entries (``LockWriteCap``, the user
entries less ``NumUserReads``), counted by the table, so every one of the 64
user reads finds an entry whatever the addresses of the lines in flight
(assertions ``lock_write_cap_leaves_room`` and
``tracker_user_read_finds_lock``). A user write at the cap waits in the user
holding register, and so does every user operation behind it. Each pool keeps
its next free entry in a register, searched in every cycle over its free
entries other than the one taken, so operations can enter in consecutive
cycles. An entry freed in the last cycle
is taken directly while its pool has no other free entry. A holding register
whose pool has no free entry waits.

One operation enters the table a cycle, from the internal, the sweep and the
user holding register in that order. Its line is compared with every entry
that is the youngest holder of its line and is not freed in that cycle, and
at most one matches (``lock_one_match``, ``lock_one_youngest``). A user read
whose match is an open user-read entry joins it. The entry's reader count
goes up, and the read waits exactly while that entry waits. Every other
operation takes a new entry of its pool. If it matched an entry, it waits
for it, and the matched entry stops being the youngest holder, is closed to
further readers and records the new entry as its successor. The holders of a
line so form a chain in the order in which they entered, and each waits only
for the one before it.

An entry is freed when its last reader leaves or its one holder releases it.
Its successor, if it has one, is then granted. The table clears the
successor's wait at once, so a read that joins it in the same cycle does not
wait, and broadcasts the successor's index to the trackers, which compare it
with their own entry one cycle later and clear their wait bit. A tracker
releases its entry only after it was granted (``lock_release_granted``), and
a failed line also leaves only once it holds its lock, because its release
grants the line to the next holder.

The order rules that follow are these:

- A write waits for every older holder of its line.
- A user read waits for every older write of its line, and for every older
  walk, sweep or command operation of its line.
- User reads of one line share one entry, and so run together, until
  another operation of the line enters behind them. A user read that arrives
  after that waits behind that operation.
- Walk, sweep and command operations hold their line alone, internal reads
  included. A walk or TABLE_READ line read therefore waits behind every older
  holder of its line, user reads too.

A line read or MAC-line read that leaves from the holding register while
its operation still waits is dropped when it returns (``discard`` and
``ml_stale`` of the tracker) and sent again once the lock is granted.

Launches
~~~~~~~~

Work reaches the data lanes and ``ang_mac`` through two launch paths. The
step launch takes one step of one tracker a cycle: an XTS delivery, merge or
commit on the data lanes, a plain delivery, merge or commit, a MAC check, a
counter-mode check or commit, or a failure. The keystream launch, beside it,
takes one keystream a cycle. A keystream is due once a counter-mode data line
(not a table line) has its counters, and the line's other steps wait for it.

Both paths choose a tracker round robin one cycle ahead and launch from
registers after checking the room again. A step choice that cannot launch is
dropped and made again. A keystream choice is held until it launches.

The launch does not check again that the chosen step is still due, because
nothing in the cycle of the choice can change it. A tracker's step changes
only through its own requests and launches, the responses to work it has
outstanding, and lock releases. A choice of the tracker that launches in the
same cycle is dropped, and a tracker with a keystream due has no step due.
Failures, deliveries, merges and commits are due only while the tracker has
nothing outstanding, and such a tracker raises no request (policy, line read,
MAC line, counters, tweak or pad). A MAC check or counter-mode check is due
only with its line parked, its MAC or counters, keystream and pad returned
and no check in flight. The only work that can be outstanding or requested
beside it is the tweak of a write-once line, and that changes nothing the
check depends on. A lock release only clears wait bits, which can make a
step due but never changes one. The assertion ``ops_launch_still_due`` in
``ang_tracker_launch`` guards this at every launch.

Returning read data goes straight to the data lanes when its tweak is known
(an XTS read), to the counter-mode check when its keystream and pad are
ready, or to a plain completion, and is otherwise parked for a later step. In each cycle the data lanes take one
operation, in this order:

#. a step launch on the lanes,
#. the held keystream,
#. returning read data.

A keystream choice that has been held for 4 cycles (``KeystreamWaitLimit``,
counted in the cycles in which the lanes are up, from the first cycle the
choice is held) turns away the step's lane launches and the returning data,
which is then parked. It launches once its result cycle is free, which an
AES-256 operation issued before the turn can hold for 4 more cycles, so a
keystream launches at most 8 cycles (``KeystreamWaitMax``) after it was
chosen. While k keystreams are due, each of them launches within 9k cycles.
The assertion ``ops_keystream_wait_bound`` in ``ang_tracker_launch`` checks the
8 cycles.

Lines complete one a cycle through a timeline of 15 places. A lane operation
takes its place at issue, 9 places from the end for an AES-128 key and 13
for AES-256, and its result returns as it leaves. A keystream takes a lane
result cycle but no place, because its result goes to the tracker's keystream
store. A completion that needs no lane enters at the end, behind the place
about to leave, when that place is empty. Such completions are finished
counter-mode checks and commits, which wait oldest first, and plain
deliveries, merges, commits and failures, which launch through the step
choice. A counter-mode line goes first when both are ready. A lane operation
issued every cycle leaves no place empty, and counter-mode lines finishing
every cycle leave no end place to plain steps, so both kinds have a bounded
wait. For counter-mode lines the oldest line waits. For plain steps a plain
turn waits, which passes round robin over the trackers that have a plain step
due with its room (commit queue room for a commit, error queue room for a
failure). The turn ends when its step launches or loses its room, and passes
on 2 cycles later.

Once the oldest counter-mode line or the plain turn has waited 2 cycles
(``CompletionWaitLimit``), the step's lane launches and the returning data are
turned away until the AES-128 issue position holds no lane operation (no
AES-256 operation was issued 4 cycles before). That cycle issues nothing into
the timeline, and the empty place it leaves reaches the end 9 cycles later.
Keystreams are not turned away. When both kinds wait, the gap goes to the kind
that did not have the last one. A counter-mode line takes its gap as it
arrives. The plain turn's step is chosen in the cycle before, ahead of the
AES-128 turn. Counter-mode lines leave a plain step's gap to plain
completions, and if the turn has ended meanwhile, another plain step or
returning data can take it. No other gap is made while one travels, nor in the
10 cycles after a plain step's gap has arrived.

From the start of the hold to the arrival of the gap takes at most 13 cycles.
A waiting line or turn may first see such a round for the other kind and the
10 cycles after it, so it completes at most 38 cycles (``CompletionWaitMax``)
after it became the oldest line or took the turn. The assertions
``ops_completion_wait_bound`` and ``ops_plain_wait_bound`` in
``ang_tracker_launch`` check the 38 cycles for each kind, and
``ops_plain_turn_launch`` checks that the turn's step launches into its gap.
While k trackers have a plain step due, each launches within 40k cycles of
becoming due, as long as every one of them keeps its room.

A lane step or returning data of an AES-128 key cannot issue exactly 4 cycles
after an AES-256 operation, keystreams included, because the two results would
meet in the same cycle (``ang_aes``, Data lanes). AES-128 lane steps (XTS
deliveries, merges and commits) therefore take turns, round robin over the
trackers that have one due. A tracker takes the turn in the cycle after its
step becomes due, unless another holds it, and keeps it until the step
launches or is no longer due. From the fifth cycle of the turn (after
``ShortWaitLimit``, 4 cycles), the step is the step choice in every cycle in
which it could launch, except the cycle in which a plain turn's step is
chosen for its gap, and no AES-256 operation issues on the lanes except a
keystream choice at its own limit. Returning AES-256 read data is parked
meanwhile.

A completion hold and the turn's step need the same free AES-128 issue
position. The hold wins that cycle, and the step launches in a later cycle
in which the position is free, because neither another hold nor a plain step
launched into a gap follows for 8 cycles. The AES-256 results issued before
the turn take up to 4 more cycles to pass, the choice ahead of the launch
takes one, and keystream choices at their limit and one completion gap or
plain step in a gap take at most 3, so the step launches at most 12
cycles (``ShortWaitMax``) after it took the turn. The assertion
``ops_short_wait_bound`` checks the 12 cycles. The next tracker takes the turn
2 cycles after the launch, so while k trackers have an AES-128 lane step due,
counting the step itself, each step launches within 14k cycles of becoming
due. Neither bound gives way to the other, and ``test-top-lane-turn`` runs
the case in which they meet: an AES-128 XTS read returns while full-line
AES-256 XTS writes commit in every cycle, beside bursts of counter-mode reads
that finish one a cycle.

In the minimal build a committed write-once or table line forms its tag at
the head of the commit queue, and its data write leaves in the cycle its tag
request is taken, so the queue sends one such line every two cycles with no
cycle lost to a MAC-line write on the shared write channel.

An AES-128 commit holds the turn only while the commit queue has room. In
the first cycle in which it holds the turn and the queue is full, it leaves
the turn and keeps a queue claim instead. The turn then passes round robin to
the next AES-128 lane step that is due, commits excluded while the claim
lasts, so an AES-128 delivery or merge is never held back by write
backpressure. In the first cycle in which the turn is free and the queue has
room, the claim takes the turn back ahead of the round robin, and it can leave
it again if the queue fills. The claim ends when its commit launches, which
it may also do from the round robin choice, or is no longer due. A commit's
wait counts only the cycles in which the queue has room, across the turn and
the claim. Once that count reaches ``ShortWaitLimit``, every other commit
(AES-128, AES-256, counter-mode, plain, write-once and command zero-fill
commits all launch through the step choice) launches only while the queue has
two places free, so a place that has come free stays free for the claimed
commit (assertions ``ops_commit_turn_reserved``, ``ops_commit_turn_room``,
``ops_claim_reserved`` and ``ops_claim_room``).

The bounds of the turn are the following.

=====================================  =======================================
step                                   launches within
=====================================  =======================================
AES-128 XTS delivery or merge          12 cycles (``ShortWaitMax``) of taking
                                       the turn, every cycle counted
AES-128 XTS commit                     26 cycles (``CommitWaitMax``) of first
                                       taking the turn, counting only cycles
                                       in which the commit queue has room
=====================================  =======================================

The commit's 26 cycles are its 4 cycles to the limit, the 12 cycles of a
step that took the turn while the queue was full, the free cycle before the
claim takes the turn back, and its own 8 cycles from the limit on, plus the
cycle of each pass. The assertions ``ops_short_wait_bound``,
``ops_commit_wait_bound`` and ``ops_claim_wait_bound`` check both. The queue
drains at the rate at which the memory port takes writes, which the unit does
not bound. The 14k bound above leaves out the cycles in which the queue is
full, and a claim's commit counts once among the k steps.
``test-top-commit-turn-full`` fills the queue with AES-128 and AES-256 XTS
writes while ``m_axi`` holds back its write channels, and runs AES-128 XTS
reads beside them. It then holds the write channels again while an AES-256
XTS read stream returns about one beat a cycle and an AES-128 commit waits on
the full queue, and checks that each AES-128 XTS read sent among the stream
returns its first beat within 26 cycles (14 plus ``ShortWaitMax``) of memory
latency.

=======================  ================  =================  ==============
launch                   data lanes        pad lane           ``ang_mac``
=======================  ================  =================  ==============
keystream                LaneEcbEncrypt    none               none
XTS delivery or merge    LaneXtsDecrypt    none               none
XTS commit               LaneXtsEncrypt    write-once tag     write-once tag
MAC check                none              the MAC value      one request
counter check or commit  none              none               one request
plain step or failure    none              none               none
=======================  ================  =================  ==============

The pad lane also takes the XTS tweak and the counter-mode pad (the block
D20 of the interface specification) of every line. Both are requested on a
channel of their own, round robin over the trackers, as soon as the line's
policy or counters are known, so neither launch path carries them. A
counter-mode check or commit waits for both its keystream and its pad, and an
XTS step for its tweak. The tracker's pad register takes a MAC value ahead of a tweak or
pad, and ``ang_crypto_share`` grants the pad lane and ``ang_mac`` round robin
between the tracker and the tree. Tweaks and pads reach the pad register
through a two-entry register slice, so a pad request leaves two cycles after
the tracker's pick at the earliest. A counter-mode check or commit reads the
keystream and the pad from the tracker's own stores and asks ``ang_mac``
ahead of write-once tags waiting in the tracker. A write-once commit forms its
tag after its encryption, from a copy of the committed line.

Read responses
~~~~~~~~~~~~~~

A line read's beat reaches the tracker from the port register of
``ang_mem``, one cycle after it was on ``m_axi`` R. In that cycle the tracker
selects the returning tracker's fields by the tag and decides as above: a
drop, an error, a lane issue, a plain completion, a counter-mode check or
parking. A lane issue addresses the key RAM of ``ang_aes`` and the tracker's
tweak RAM in the same cycle. The drop and retry rules, the reorder buffer and
the line locks act on the beat in this cycle.

Two paths cross unit boundaries without a register on either side. The
first runs from the port register of ``ang_mem`` through its fall-through
queue and the lookup into the key RAM address and the lane start of
``ang_aes``. The second runs from the last round in ``ang_aes`` through the
tracker's result slot into the ``s_axi`` R register of ``ang_front``.

=========  ============================================================
cycle      XTS read with an AES-128 key, beat on ``m_axi`` R in cycle 0
=========  ============================================================
0          port register in ``ang_mem``
1          lookup, key RAM and tweak RAM read, lane issue
2          whitening and round 1 into the first stage register
3 to 10    rounds 2 to 9
11         round 10, into the ``s_axi`` R register
12         ``s_axi`` R valid
=========  ============================================================

An AES-256 key adds four cycles. With the two cycles of the request path, an
XTS read's first beat comes 14 cycles (AES-128) or 18 cycles (AES-256) over
memory latency (``make test-top-perf``). A counter-mode read whose counters
and MAC line are cached pays the port cycle as well and returns its first
beat 8 cycles over memory latency (``make test-top-counter-perf``).

Write responses
~~~~~~~~~~~~~~~

A committed line keeps a record under its line lock from its commit until it
finishes. It finishes after its last ``m_axi`` B: its lock is released one
cycle later, and its burst, its internal client and, if it failed, the error
queue are told. The tracker takes a B in every cycle in which one is offered,
from the data, re-encryption and metadata classes in that order (assertion
``crypto_wr_rsp_taken``). The memory port hands at most one B a cycle to
those queues together, so a re-encryption or metadata B waits only behind a
data B, and no engine B queue fills (``engine_b_room`` in ``ang_mem``).

A line does not finish with its last B when it failed and the 4-entry error
queue is full, when it is an internal line and the result slot holds an
internal line in that cycle, or when its written flag must be cleared (see
below). It then waits with its lock and record, so waiting lines need no
storage beyond the records that the line locks already hold. A waiting line
is picked round robin into a pick register a cycle ahead, and it is checked
again there with the error queue, the result slot and the clearing write of
that cycle. If it may go, it finishes (or sends its clearing write) ahead of a
new last B, which then waits in turn, and otherwise it returns to the waiting
lines. At most one line finishes in a cycle. The error queue drains to
``err_event`` whatever memory does, so a failed line waits only for the log.

In the minimal build the data write and the MAC-line write of a write-once
line leave independently, and the MAC-line write carries the line's written
flag. If either gets an error B, the line sends one more MAC-line write once
both Bs are in, with only its flag byte strobed and cleared, and finishes on
that write's B. The line then counts as unwritten. If the clearing write
fails as well, the flag stays as memory holds it.

A write to a written write-once line is refused with type 9 in the minimal
build once its policy, its MAC line and every beat are in, and only if a
strobe is set. The refusal is made on the tracker's next state, so no step is
chosen ahead of it.

B list
~~~~~~

Every protected write burst takes one of 128 entries of the B list with its
first line and keeps it until its B has left on ``prot_b``. The entry counts
the burst's lines that are accepted and not yet answered by memory or
dropped, and it collects their errors. A memory response or drop is counted
one cycle after it is reported.

The bursts of one ID form a chain in AW order. A burst is linked to the
youngest older burst of its ID in the cycle after its first line, and it
waits until that burst has been picked. A burst whose lines are all answered
and that waits for no older burst is picked round robin from registered
state, one a cycle, into the output register that drives ``prot_b``. A pick
releases the next burst of its ID for the following cycle, so one ID can
send a B every cycle, and a burst that waits (for a sweep context, for
example) holds back only the later bursts of its own ID. A finished burst is
picked before 128 other picks have passed (``border_pick_wait_bounded``), and
its B is offered three cycles after its last line's response at the
earliest.

============================  ====================================================
assertion                     checks
============================  ====================================================
``border_id_order``           no older burst of the same ID, by acceptance, waits
                              when a burst is picked
``border_entry_accounted``    every entry is in use, free or released in the last
                              cycle
``border_open_unused``        a burst never takes an entry in use
``border_send_of_picked``     a B leaves only from a picked entry still in use
``border_pick_wait_bounded``  at most 127 picks of others while a burst is ready
============================  ====================================================

Command fence
~~~~~~~~~~~~~

``epoch_busy_o`` has one bit for each value of the command epoch
(``cfg_i.epoch``). A bit is set while an operation taken in that epoch is
still in the unit: a user line until its response has left, and a walk,
command or sweep line until its last step. The lines of a table page's sweep
are left out, so no command waits for that sweep. It holds no key ID, and
it writes its lines back with their contents unchanged.

ang_aes
-------

The unit holds 64 key slots and the integrity key, four data lanes that
together take one 512-bit line per cycle, and one pad lane that takes one
128-bit block per cycle. Every stage computes one AES round, with the round
key expanded on the fly beside it, and the whitening shares the first stage
with round 1.

Key slots
~~~~~~~~~

``key_load`` writes slot ``key_id`` with ``data_key`` (K1), ``tweak_key`` (K2)
and the size ``aes256``. An AES-128 key uses bytes 0 to 15 of each field. The
unit expands K1 after the handshake and stores the decryption start key beside
it, so ``key_load_ready`` is deasserted for a few cycles after a load.
``key_zero`` clears one slot. After reset every slot is cleared by a sweep of
one slot per cycle, and ``keys_ready`` is asserted when the sweep has finished.
Loads and zeroization wait for the sweep.

Every start key is stored as the first two round keys of its direction, so the
first pipeline stage takes round key 1 from the RAM word and computes only the
key of round 2 beside round 1. For an AES-128 key the unit computes round key 1
of K1 and K2 during the load. An AES-256 key is already its first two round
keys. The integrity key register holds Ki and its round key 1 likewise.

=================  ===================================================  ========
RAM                word, low half first                                 bits
=================  ===================================================  ========
key RAM            K1 round keys 0 and 1, round keys Nr and Nr-1        512
tweak key RAM      K2 round keys 0 and 1                                256
=================  ===================================================  ========

Both builds use these word widths (64 words each). A cleared slot holds the
round keys of the all-zero AES-128 key.

``integrity_key`` loads Ki (AES-128). The unit then computes H = AES_Ki(0)
on the pad lane and presents it on ``hash_key`` for one cycle with
``hash_key_valid``, 12 cycles after the handshake, or up to 4 cycles later
when AES-256 pad requests were issued just before. ``integrity_key_ready`` is
low from the handshake until ``hash_key_valid``, and ``pad_req_ready`` is low
while H waits to be issued. Pad requests under Ki ignore their key ID.

=====================================  ==========================
figure                                 cycles
=====================================  ==========================
reset sweep, until ``keys_ready``      64
``key_load_ready`` low after a load    10 (AES-128), 13 (AES-256)
``key_zero_ready`` low                 while a load is expanded
=====================================  ==========================

``lane_issue_ready`` equals ``keys_ready``, a register. The issuer must keep
result cycles apart itself: an issue must never be presented whose result
cycle an earlier issue of the other key size already holds. The assertion
``lane_result_cycle_free`` checks this on the input side. The tracker waits
for ``keys_ready`` before it issues to the lanes and never uses
``lane_issue_ready`` for a decision.

A request to a slot that was never loaded or was zeroized computes with an
all-zero AES-128 key, in both directions. Software must never use such a slot, and the policy refuses it.

Data lanes
~~~~~~~~~~

A line operation is issued in two cycles. In cycle c the ``lane_issue``
handshake carries the operation and the key ID, and the key RAM is read. In
cycle c+1 ``lane_payload`` carries the line, the XTS tweak T and a tag, and
the whitening and round 1 are computed from it and the key RAM's word into
the first stage register. The payload input is sampled exactly one cycle
after every issue handshake and has no valid of its own.

=================  ==========================================================
operation          result
=================  ==========================================================
LaneXtsEncrypt     XTS encryption of the four blocks with K1. Block j uses
                   T·α^j, with T given already encrypted under K2
LaneXtsDecrypt     XTS decryption, the inverse of the above
LaneEcbEncrypt     each block encrypted alone with K1 (keystream). The tweak
                   is ignored
=================  ==========================================================

The result appears on ``lane_result`` in cycle c+Nr, where Nr is 10 for
AES-128 and 14 for AES-256 keys. The result is driven from the last round
without a register, so the receiver registers it. Operations of both key
sizes share the lanes, so an AES-128 issue exactly 4 cycles after an AES-256
issue is not allowed (Key slots above). No stall exists, and results leave in
the order of their result cycles.

Pad lane
~~~~~~~~

A ``pad_req`` handshake carries one block, the key selection (K2 of
``key_id``, or Ki) and a tag. The encrypted block appears on ``pad_rsp``, from
a register, exactly Nr+1 cycles after the handshake. Ki is an AES-128 key.
``pad_req_ready`` is deasserted only for a result-cycle conflict between key
sizes and while H is being computed. It depends on ``pad_req_valid`` and on
the key selection and key ID of the request, because the requesters rely on
the fixed latency and cannot keep result cycles apart themselves. The path
has a split of its own (Layout, Unit boundaries).

ang_mac
-------

``hash_key`` gives H. The unit computes H^2, H^3 and H^4 in its multipliers,
with ``req_ready`` and ``hash_key_ready`` low for six cycles after the
``hash_key_valid`` pulse, and high again in the seventh. Requests before the
first ``hash_key`` are not accepted. A request accepted in the cycle of the
pulse is hashed under the previous H.

A request carries a 512-bit line, a 128-bit mask, a 56-bit expected tag and a
tag of the requester. Two cycles after the handshake ``mac_rsp`` returns:

===========  ================================================================
field        value
===========  ================================================================
value        GHASH_H(C0, C1, C2, C3) xor mask, where Cj is bytes 16j to
             16j+15 of the line, GCM bit order, starting from zero and with
             no length block, so the hash is C0·H^4 + C1·H^3 + C2·H^2 + C3·H
tag56        bytes 0 to 6 of value
match        tag56 equals the expected tag
===========  ================================================================

The mask is the Carter-Wegman pad for a counter-mode check, the
address-bound block for a write-once or table line (whose value then goes to
the pad lane), or zero. The unit accepts one request per cycle and never
stalls once the powers are ready.

ang_tree
--------

The unit serves every counter and MAC operation of the default build. It
holds the on-chip root counters, the counter source, the two sweep contexts
and the metadata cache (``ang_mcache``, instantiated inside it), and it runs
verify walks and write-backs on the metadata class of ``ang_mem``. It is
built only with ``EnableTree``.

=======================  ==========  ==================================================
port                     direction   use
=======================  ==========  ==================================================
``cfg_i``                in          range base, mask and size, metadata base, enable
``ctr_req``              in          counter operations, valid/ready, ``ctr_req_t``
``ctr_rsp``              out         results, valid only, ``ctr_rsp_t``
``mac_store``            in          a data line's new MAC, valid/ready, ``mac_store_t``
``sweep_start``          out         an overflowed page and its context, valid/ready
``sweep_done``           in          valid and context: the sweep's last B has returned
``pad_req``/``pad_rsp``  out/in      pad-lane blocks under Ki for node and block tags
``mac_req``/``mac_rsp``  out/in      GHASH of nodes and counter blocks
``meta_rd_*``            out/in      metadata line reads, ``mem_rd_req_t``/``mem_rd_rsp_t``
``meta_wr_*``            out/in      metadata line writes, ``mem_wr_req_t``/``mem_wr_rsp_t``
``err_event``            out         write-back failures (type 6), valid/ready
``sweep_swept_o``        out         swept bits of both contexts, registered
``sweep_busy_o``         out         context taken, from the overflow to ``sweep_done``
``sweep_page_o``         out         page of each context, valid while it is taken
``sweep_key_id_o``       out         key ID of each context, valid while it is taken
``sweep_keyed_o``        out         context taken with a key ID (not a table page)
``ctr_source_o``         out         the counter source's next value (``CTRSRC``)
``retry_pass_o``         out         one pulse for each metadata fetch or check that passed on its retry
``idle_o``               out         no operation, walk, write-back or sweep in flight
=======================  ==========  ==================================================

The port names follow the house convention: ``ctr_req_valid_i``,
``ctr_req_ready_o``, ``ctr_req_i``, ``ctr_rsp_valid_o``, ``ctr_rsp_o``,
``mac_store_valid_i``, ``mac_store_ready_o``, ``mac_store_i``,
``sweep_start_valid_o``, ``sweep_start_ready_i``, ``sweep_start_o``,
``sweep_done_valid_i``, ``sweep_done_ctx_i``, ``pad_req_valid_o``,
``pad_req_ready_i``, ``pad_req_o``, ``pad_rsp_valid_i``, ``pad_rsp_i``,
``mac_req_valid_o``, ``mac_req_ready_i``, ``mac_req_o``, ``mac_rsp_valid_i``,
``mac_rsp_i``, ``meta_rd_req_valid_o``, ``meta_rd_req_ready_i``,
``meta_rd_req_o``, ``meta_rd_rsp_valid_i``, ``meta_rd_rsp_ready_o``,
``meta_rd_rsp_i``, the same four groups for ``meta_wr``, ``err_event_valid_o``,
``err_event_ready_i``, ``err_event_o``, ``sweep_swept_o``, ``sweep_busy_o``,
``sweep_page_o``, ``sweep_key_id_o``, ``sweep_keyed_o``, ``ctr_source_o``,
``retry_pass_o`` and ``idle_o``, with ``clk_i``,
``rst_ni`` and ``cfg_i``. The parameter ``McacheKiB`` (default 32) sets the
cache size.

The tracker sends a counter operation only while it holds the line's lock
and knows the page's policy, so the unit never sees two operations of one
line at once, except CtrReads (reads share a line's lock, and a retry's
CtrRead can meet another read's). Operations of different lines may complete in any order, and
``ctr_rsp`` returns the request's tag. The tracker takes every response in the
cycle it is valid.

=================  =========================================================
operation          effect and result
=================  =========================================================
CtrRead            The line's major and minor, and its stored MAC from its
                   MAC line. A line of a page under sweep that is not yet
                   swept gets the old major and minor from the context. With
                   ``retry`` set the MAC line is fetched from memory again
                   first, and its fields that are not dirty are replaced
CtrIncrement       The minor advances by one and the new major and minor are
                   returned. A minor of 127 overflows the page (new major,
                   cleared minors, this line minor 1 and swept, context
                   taken with the request's ``key``, ``sweep_start``
                   raised). Overflow of a page under sweep, or with both
                   contexts busy, waits in the unit
CtrSetWritten      A write-once line: minor 0 becomes 1 and (major, 1) is
                   returned. A minor that is already 1 returns fault 9 and
                   changes nothing
CtrInitFirst       A new major for the page and cleared minors. The page's
                   level-1 node is written fresh, with its other seven
                   counters zero, and the cached counter blocks of the
                   sibling pages are dropped. Returns (major, 0)
CtrInitNext        As CtrInitFirst, but the level-1 node is fetched and
                   verified and only this page's counter changes
CtrSweepCommit     The line takes minor 0 under the page's new major and is
                   marked swept. Returns (major, 0)
=================  =========================================================

Every ``ctr_req`` carries the ``key`` of its line's policy (key ID, key size
and the policy's ``contain`` bit), with ``keyed`` clear for a table line. The
unit keeps it only from an overflowing CtrIncrement, in the context and on
``sweep_start``, and ``sweep_keyed_o`` shows which busy contexts hold a key
ID.

The ``unswept`` field of a CtrRead result is set when the line's page is
under sweep and the line is not yet swept, so the old counter was returned. A
sweep line operation reads it first and leaves a line without it untouched,
and CtrSweepCommit is sent only for a line that was unswept at its CtrRead
and passed its check, under the same lock. A sweep line that fails its check
gets no counter operation and no ``mac_store``. It stays unswept, is logged,
and once the context frees it reads under the new major with minor 0, which
fails its check.

The fault field is 0 on success, 2 when a counter block or node on the path
fails its check twice, 4 when a metadata read fails twice, 9 for a second
write-once write, and 12 when CtrIncrement, CtrSetWritten or CtrSweepCommit
finds the page's major at 0. A failed operation changes no counter. CtrRead
returns a major of 0 without a fault, because the unit does not know page
modes, and the tracker turns it into type 12, or 13 for a table line. The
tracker also logs a fault 12 on a table line as type 13, while ``TABLE_READ``
and ``TABLE_WRITE`` on such a line still complete with ``UNINIT``.

A data line's ``mac_store`` follows the rule of a counter block's MAC. It
updates the MAC line when the line is cached, is held and merged when the
line has a fill outstanding, and otherwise allocates the line in the cache
(ang_mcache, MAC lines). No store goes to memory by itself, so the only
writes of a MAC line are its own write-backs, and a fill of that MAC line
waits for every such write still in flight. A retry's refetch never replaces
a MAC line held in the failed-write-back buffer, because the engine wrote
that copy itself.

A CtrInitFirst and the overflows of its group of eight pages are ordered in
the last pipeline stage, where both are decided. A CtrInitFirst waits there,
before it takes its walk, while a context holds any page of its group. An
overflow in the group waits while that CtrInitFirst waits for a context and
while its walk runs, and once the walk has reset the group the overflow finds
its page uninitialized (fault 12). Overflows that waited for the CtrInitFirst
are offered again in the cycle after it leaves that wait, so none is left
parked when no context frees. After a failed walk they fail with its fault,
because the walk checked nodes on their path. The command engine waits for a
sweep of the page itself before it sends the CtrInitFirst, because the
operation holds the page's first line, which that sweep may still need.

CtrInitFirst is admitted like a verify walk over the page's level-1 node and
the eight counter blocks under it. It waits while any of those lines has an
MSHR, a write-back or a masked write in flight, holds the node's MSHR until
it has installed the node, and drops the sibling counter blocks wherever the
unit holds them (cache, failed-write-back buffer or pipeline). The level-2
node above is not evicted while the walk runs, because nothing pins it
between the drop of the old level-1 node and the install of the new one, and
it must not be written back with a counter for the dropped image.

A sibling counter block that is held for parked operations (ang_mcache, Held
lines) is never skipped. Its drop fails, and the walk tries it again 8 cycles
later, until the hold ends. While the walk runs, no new hold can start on a
block of its group. An operation of the group that misses its counter block
parks behind the walk, and so does a CtrRead that hits its block but would
start or join a MAC-line fill, unless a walk woke it. The drop therefore
waits only for holds that existed when the walk started
(``test-tree-init-held``).

A write parked for an overflow is offered again whenever a context frees or
any counter block is written, which covers a change of its own page's block. A write that would overflow a page under
sweep waits in the unit while the
tracker holds its line lock. Such a line has been swept already, so the sweep
must never wait for its lock. The unit shows the swept bits of both contexts
on ``sweep_swept_o`` (one 64-bit vector per context, registered), and the
sweep unit sends no operation for a line whose bit is set. A line that is
swept after its operation was sent is found swept by that operation's
CtrRead, and the operation then finishes without a write.

After a ``mac_store`` handshake every later ``ctr_req`` of that line returns
the stored MAC. The tracker sends exactly one ``mac_store`` for every
successful CtrIncrement, CtrSetWritten, CtrSweepCommit and zero-fill write,
before it releases the line's lock. It holds the line's data write until its
``mac_store`` handshake, so the tag is in the unit before the line's B can
arrive. A counter-mode line's tag is computed before that write, and a
write-once line's tag after its XTS encryption. Write-once tags are formed in
commit order from a copy of each committed line, ahead of the queue of data
writes, so the tags of several lines can be in the MAC and the pad lane at
once.

Every metadata read has its response room reserved when it is issued, so
``meta_rd_rsp_ready_o`` and ``meta_wr_rsp_ready_o`` are held high.

Requests are taken from the second cycle after reset, once the unit has
registered ``cfg_i``. Each of ``ctr_req`` and ``mac_store`` has a one-entry
holding register, and its ready is high whenever that register is empty, so
neither ready depends on an input of the unit. A request that cannot issue in
the cycle of its handshake waits in the register and issues from it. No
``ctr_req`` issues while a ``mac_store`` waits there, so a ``ctr_req`` taken
after a ``mac_store`` never passes it (assertion ``issue_new_after_store`` in
``ang_tree_pipe_issue``). The unit is not idle while either register holds a
request. The range base that ``sweep_page_o`` and ``sweep_start`` add to a
context's page also comes from the registered configuration, so no output
follows ``cfg_i`` in the same cycle.

A CtrRead or CtrIncrement whose counter block (and, for a CtrRead, MAC line)
is cached answers in cycle c+4 when it issues in the cycle c of its
handshake. The unit takes one operation a cycle on hits. An operation that writes a
bank (CtrIncrement, CtrSetWritten, ``mac_store``) uses that bank's single port
twice, once to read and once to write, so each bank does at most one such
operation for every two port cycles of other reads. An operation on the line
that the bank has just written (the next CtrIncrement of a page, or the next
``mac_store`` to a MAC line) takes the line from the write buffer and uses the
port only to write. A stream of two
CtrReads, one CtrIncrement and its ``mac_store`` on a cached page is taken at
three lines in four cycles.

An operation that misses is parked and offered again when the walk, fill or
context it waits for is done. Parked operations are answered in any order.
The unit's own work (counter advances, walk operations, write-backs, buffered
stores and evictions) takes the pipeline's issue port first, in that order.
Walk operations include the installs of walks and of MAC-line fills.
Replays, ``mac_store`` requests and new ``ctr_req`` requests share what is
left in round robin, so a replay waits for at most two other requests of
that group. The park offers its woken operations one at a time, in round
robin over its 64 entries, so a woken operation is offered after at most 63
others. A replay that waits while an operation takes a bank's tags gets
the turn, and then issues ahead of all but the advances (ang_mcache, Held
lines). The lines that a walk or fill brings in stay cached
until the operations it woke have replayed (ang_mcache, Held lines), which
bounds the walks and fills that one operation can wait for.

=================================  ======
resource                           number
=================================  ======
parked operations                  64
verify walks in flight             4
MSHRs (walk lines and MAC fills)   16
write-back slots, tree lines       4
write-back slots, MAC lines        2
failed-write-back entries          4
stores waiting for a MAC-line way  4
=================================  ======

ang_mcache
----------

The metadata cache holds counter blocks and tree nodes in one bank and MAC
lines in the other, so the counter and MAC lookups of one operation are done
in the same cycle. Each bank has ``McacheKiB`` sets of 8 ways of 64-byte
lines (a size of 32 gives 32 KiB in all). The unit works with any power of
two from 1, and its unit tests use 1 and 4 to force evictions, while the
engine supports the sizes that the specification lists (8, 16 and 32). Tags
and lines are single-port SRAM behind ``ang_ram_1rw``, one word of eight tags
per set and one line per word. Valid, dirty and
bookkeeping bits are flops, so reset empties the cache in one cycle.

``ang_tree`` drives the cache through a five-stage pipeline. Stage 0 reads the
tags of the set, stage 1 compares them and reads the line, stage 2 receives
the line, stage 3 decides and updates the bits, and stage 4 writes the set's
tag word for an install and puts a changed line into a one-line write buffer
in front of its bank. The buffer writes the array in the next cycle in which
stage 1 does not read that bank, and an operation is held back only when a
second write would find the buffer still full and the operation is not a hit
on the line being written. Reads take a line from stage 4 or from the buffer
when it is newer than the array. A stage-1 hit on the line that the buffer
holds after that cycle does not read the array at all, so the buffer can
drain in the same cycle.

An install writes the line's bits in stage 3 and the set's tag word in stage
4, so for one cycle the way reads as valid with the tag of the line it
replaces. Every lookup compares the tag word that it read in stage 0 with the
live bits, in stage 1 and again in stage 3. An operation that reads tags
therefore does not issue in the four cycles after an operation that can
install in the same bank has issued (an install in the tree bank, and a
MAC-line fill, a block MAC write or a buffered store in the MAC bank). No
lookup can then pair the replaced tag with the new bits, the stage-4 write
finds the tag port free, and the next install reads the written word before
it writes the word back with one tag changed. The assertions
``mcache_tree_no_read_near_install`` and ``mcache_mac_no_read_near_install``
in ``ang_mcache`` check that no set's tags are read in the cycle of an install
of that set or in the two cycles before it, and
``mcache_tree_tag_follows_install`` and ``mcache_mac_tag_follows_install``
check that every install writes the tag word of its set in the next cycle. A
pipeline that used the tags in a later stage would need a wider window.

Victim choice starts at the set's rotating pointer and takes an empty way
first, then a clean way, then a dirty way, which starts a write-back. A way
that is held for parked operations (see Held lines) is never taken, by an
install, an eviction or the drop of a first initialization. When no way
qualifies the install takes none and is tried again, and the unit evicts a
leaf of another set.

======================  ==================================================
group                   use
======================  ==================================================
``tree_tag_*``          stage-0 tag read and stage-4 tag-word write
``tree_data_*``         stage-1 line read, stage-4 line write
``tree_state_o``        valid, dirty, children and parent way of every line
``tree_line_*``         stage-3 write of one line's bits
``tree_child_inc/dec``  stage-3 change of one line's children count
``tree_release_*``      children count decrement when a write-back is done
``mac_*``               the same groups for the MAC-line bank, whose bits
                        are valid, filling, and a valid and a dirty bit
                        for each of the nine fields (eight line MACs and
                        the block MAC)
``fill_alloc_*``        one MSHR for a MAC-line fill
``walk_alloc_*``        the MSHRs of a whole walk, taken in one cycle
``mshr_find_*``         lookup of a line among the MSHRs (four ports)
``mshr_issue_*``        the next MSHR read for memory
``mshr_fill_*``         fetched line, written into the MSHR line store
``mshr_read_*``         read of a fetched line, result one cycle later
``fwb_*``               failed-write-back buffer: push, two lookups, free
======================  ==================================================

Tree lines
~~~~~~~~~~

Every cached node or counter block has its parent cached, and a line's
children count covers its children that are cached, being written back, or
reserved by the walk that installs them. A line is evicted only when its
count is zero. A clean line leaves at once. A dirty line moves to a
write-back slot, which computes its MAC under its parent's counter and
keeps the parent's count until memory has answered OKAY, so a parent is
never written back before its children. An install that finds no way makes
one leaf of the cache leave.

A line whose write-back fails twice moves to the failed-write-back buffer. A
fetch of that line is answered from the buffer, and the line is installed
dirty again, with a fresh counter in its parent, because its content has
already been on the bus under the old one. When the buffer is full the line
is dropped.

MAC lines
~~~~~~~~~

A store to a MAC line that is not cached allocates the line without a fetch,
with only the stored field valid and dirty. The unit never sends a store, or
a counter block's MAC, to memory as a masked write of its own. A store that
cannot allocate at once waits in the four-entry store buffer and is tried
again. A read of another field fills the line, and the fill replaces only
fields that are not dirty, as does the refetch of a CtrRead with ``retry``.
A write-back writes the dirty fields with a byte mask, so a stored MAC
reaches memory when its line is written back, not at the store. A counter block's MAC goes the same way. A line
with a fill outstanding is never evicted, a fill is never started while a
write of its line is in flight, and two writes of one MAC line are never in
flight together.

A walk that needs its block MAC fetches the page's first MAC line even when
the line is cached without that field. From the walk's admission until memory
answers its read of the line, or until the walk leaves, the cached line is not
evicted, so no write of it can race the fetch. Stage 1 passes over that way in
its victim choice, and stage 3 refuses a dirty victim for which stage 2 found
the walk's fetch still unanswered. Because neither stage sees MSHRs taken in
the same or the previous cycle, a walk is not admitted while an allocation in
stage 2 or 3 has its MAC line as the victim. A refused allocation is tried
again, and from the cycle after the answer the line can be its victim. No MAC
line is therefore written to memory while a read of it is in flight, which the
assertions ``exec_mac_victim_unfetched`` in ``ang_tree_exec``,
``wb_mac_write_unfetched`` in ``ang_tree_wb`` and
``walk_slot_mac_pin_unanswered`` in ``ang_tree_walk_slot`` check
(``test-tree-mac-claim-heavy-seed7``, ``test-tree-mac-pin``).


The walk's fill of the line comes only after its installs. If an eviction has
started a write of the line after the answer, memory holds newer fields than
the walk fetched, so that fill installs none of them. It clears the fill mark
of a cached line and ends the walk, and the reads that the walk woke fetch the
line again. Otherwise the fill merges into the line under its dirty fields, as
a fill does (assertion ``exec_mac_stale_untaken`` in ``ang_tree_exec_mac``).
Before this rule the line stayed out of victim choice until the walk's fill,
so an allocation of its set could wait for every install of the walk
(``test-tree-mac-pin`` measured 505 cycles after the answer).


A MAC line whose write-back fails twice is logged once, like a tree line.
When the cache holds the line again, because a store has allocated it since
the write-back started, the failed fields are merged into it under the
fields that stores have written since. Otherwise the line moves to the
failed-write-back buffer with its failed fields and takes no way, so that
fills of its set go on. The line is still fetched from memory. The fill that
installs it takes the buffered fields and leaves the line clean and the
entry in place, so evicting the line writes nothing and a later fill finds
the entry again. The first store or block MAC that changes the line, whether
it hits the filled line or allocates the line, takes the buffered fields
dirty and frees the entry. A walk takes the block MAC from the buffer when
the buffer holds it. A line that finds the buffer full is dropped, and the
stale fields in memory fail the next check of their data lines. Tree lines
take the lowest free entry and MAC lines the highest, and a tree line wins
an entry pushed in the same cycle.

MAC lines never take the two lowest entries, so two entries always remain
for tree lines, because a dropped node would fail every page under it
(``test-tree-fwb-tree-room``).

A buffered MAC line is also written back again from the buffer, so that it
leaves even when its page is never written again. Such a retry takes a free
MAC-line write-back slot in any cycle in which no other retry holds one and
no retry pause runs, ahead of an eviction that wants the slot in the same
cycle. At most one slot therefore holds a retry, and the other always ends
at a memory answer, so evictions still get a slot and steady MAC-line
write-back traffic cannot hold the retry back. The buffered MAC lines that
are not being written are chosen in round robin by entry, starting after the
entry retried last, so a line that keeps failing cannot hold back the other
(``test-tree-fwb-retry-busy``). The retry writes the line's buffered fields
as the byte mask. The slot shows the line as being
written back from that cycle, so no fill of it starts, and the write waits 4
cycles and then until no MSHR holds the line. A fill that read memory before
the write would otherwise install the older fields after the entry is gone.
On OKAY the entry is freed. An error response is answered by one more write,
and after a second failure the entry stays, nothing is logged again, and no
buffered MAC line is written again for the next 1,023 cycles. A store or
block MAC that takes the buffered fields frees the entry as before, and a
slot whose entry has gone that way writes nothing more. A retried write that
was already sent is answered first, because no slot issues a write of a line
while another slot's write of that line waits for its answer, so the retried
write never lands after the newer one. A buffered MAC line therefore leaves
the buffer at its first retried write that memory answers OKAY
(``test-tree-fwb-retry``). The assertions ``wb_retry_one_slot`` in
``ang_tree_wb`` and ``fwb_retry_one_at_a_time`` and ``fwb_retry_round_robin``
in ``ang_mcache_fwb`` check these rules.

A store that allocates a buffered MAC line takes the buffered fields, dirty,
with the stored field written over them, and frees the entry. A later fill
then finds the line cached and replaces none of its dirty fields, so the
stored value is never lost to the older buffered one
(``test-tree-fwb-store``). The same holds for a store that waits for a fill
of the line, so wherever a store and the buffer name the same field, the
store wins. The pipeline issues no MAC-line lookup for 4 cycles after it
issues a MAC-line fill or allocation, so the buffer lookup of stage 2 always
sees the latest push and free.

Held lines
~~~~~~~~~~

A line that a walk or a fill brings in for parked operations is held until
each operation that the walk or fill woke has replayed once. Three kinds of
hold exist:

- A walk holds the counter block that it installed or found cached, from
  that install until the last operation it woke has replayed. Meanwhile its
  walk slot starts no other walk.
- A MAC-line fill holds the counter block of the read that allocated it,
  from the allocation, and the MAC line, from its install, until the last
  read it woke has replayed. Meanwhile its MSHR is not given out again.
- A walk's own fill of the block's MAC line holds that MAC line, and the
  block again, in the same way.

A hold ends at the replay, whatever the replay's outcome, with one
exception. A CtrRead that its walk woke and that finds no MSHR for its
MAC-line fill, or finds its MAC line being written back, keeps the walk's
hold and replays again at the next walk, fill or write-back end. Its fill
takes the block's hold over at allocation. Without this the block could be
evicted before the read came back, and the read would be walked again
(``test-tree-hold-mshr-wait``). At most 4 walk holds and 16 fill holds exist
at once.

The read keeps the hold only when at least one MSHR is free or serves a
fill, and while any read keeps a hold in this way, a walk is admitted only
when one MSHR stays free after it. A fill needs no way of the tree bank and
always ends, so the kept hold cannot deadlock with walks that wait for a
way. When walks own all 16 MSHRs the hold ends at the replay as usual, and
the read may be walked again. This needs walks admitted before the read's
MSHR reservation (below) was granted, because a walk admitted while a
reservation is held leaves one MSHR free. No other hold waits for memory,
for another line or for a free way.

Every read that finds no MSHR for its MAC-line fill, whether or not it keeps
a hold, asks for the MSHR reservation. The ask is kept while the read is
parked or woken, and across every later replay until the read finishes or
allocates or joins the fill of its MAC line. A replay that parks for another
reason (a walk of its counter block, evicted meanwhile, a first
initialization of its group or a write-back of its MAC line) keeps the ask.
The unit grants the reservation to one asking read at a time, in round robin
over the 64 park entries. While it is held, a fill of any other read is
allocated only when two MSHRs are available and a walk only when one stays
available after it. The owner is woken as soon as one MSHR is available if
its last replay found no MSHR, and otherwise when what it parked on ends. It
takes the next MSHR that frees, at its first replay after that. The
reservation ends at the owner's replay that finishes the read or allocates
or joins the fill of its MAC line, and at reset, and at no other time. A
replay that misses the counter block therefore keeps it, and the replay
after that walk finds the block, which the walk holds for it. A read that
asks for the reservation sees at most 63 other reads granted it before it. The assertions ``park_reserve_kept`` (an available MSHR stays available
until the owner replays) and ``park_mshr_turn_bound`` (at most 63 grants to
others) in ``ang_tree_park`` check this (``test-tree-mshr-turn``). A walk
returns its MSHRs when it has installed its lines, one walk slot a cycle,
and not when its hold ends.

A woken operation whose walk or fill failed takes the fault (2 or 4) at its
replay and is answered with it, and its hold ends there. An operation that
parks on a walk or fill in the cycle that the walk or fill wakes its
operations is woken in the same cycle and holds the line as they do.

A parked operation that a walk or fill woke therefore finds the block and
MAC line it waited for at its next replay. It waits in a row for at most
three walks and fills: the walk of its group's first initialization, its
own walk and one MAC-line fill. The assertion ``park_miss_bound`` in
``ang_tree_park`` checks the three for every parked operation, and
``exec_held_block_hit`` and ``exec_held_mac_hit`` in ``ang_tree_exec_ctr``
check
that a woken operation finds its lines.

Waits for a free walk slot, MSHR or write-back slot, and for a sweep
context, are not counted there, and each of them starts the count again.
They are bounded by turns instead. A read that finds no MSHR for its
MAC-line fill takes the MSHR reservation described above. An operation that
finds no free walk slot asks for the walk-slot turn, and an overflow that
finds no free sweep context, on a page that is not under sweep, asks for the
context turn. Each turn has one owner at a time and is granted in round
robin over the 64 park entries, so an operation that keeps asking sees at
most 63 others granted the turn before it. While the walk-slot turn is
held, other operations start a walk only while two slots are free, and the
owner is woken as soon as one is free. While the context turn is held, other
overflows take a context only when both are free, and the owner is woken
with the other overflows when a context frees.

An ask for the walk-slot turn lasts until the operation's next replay, and
the turn ends at the owner's first replay that does not find every walk
slot taken, because that replay starts or joins a walk or finds its block.
An overflow asks for the context turn from its first replay that finds no
context until it finishes, and the context turn ends only when its owner
finishes, by taking a context or because a sweep of its page has made the
increment fit. A replay that misses the owner's counter block parks on a
walk and keeps the turn, and the walk holds the block for the replay after
it, so the owner cannot lose a freed context to a miss. Both turns also end
at reset, with their round-robin pointers. An entry is not granted a turn
in a cycle in which it is updated, so a turn never goes to an operation
that has just finished. The assertions ``owner_grant_bound`` and
``owner_asked`` of the two round-robin owners ``u_walk_turn`` and
``u_ctx_turn`` (``ang_tree_owner``, described below), ``exec_walk_turn``
and ``exec_ctx_turn`` in ``ang_tree_exec_ctr``, and
``park_reserve_kept_over_walk`` and ``park_ctx_turn_kept_over_walk`` in
``ang_tree_park``, check these rules (``test-tree-walk-turn``,
``test-tree-context-turn``).

A walk that has waited 64 cycles in admission asks for the admission claim,
which one walk holds at a time and which passes in round robin over the 4
walk slots, after the slot that held it last. The claim ends when its walk
is admitted or leaves admission. While it is held, other walks are admitted
only while the claimant's need (its lines, plus one while a read keeps a
hold or holds the MSHR reservation) stays available after them, and a fill
only while that need plus one stays available. The fills of the reservation
owner and of reads that keep a walk's hold are exempt, because walks in
flight can wait for the ways those reads hold, and the claimant can wait for
those walks. MSHRs that free are therefore kept for the claimant, which is
admitted once the fills and walks that were in flight when it took the
claim, and the fills of those exempt reads, have freed enough of them,
whatever new reads keep missing. A walk
that asks sees at most 3 other walks granted the claim before it. The
assertions ``walk_claim_bound``, ``walk_claim_room`` and
``walk_claim_admitting`` in ``ang_tree_walk`` check this.

An install whose victim is a dirty leaf needs a tree-line write-back slot.
A walk whose install finds no slot it may take, while a slot is all that
keeps it from evicting the victim, asks for the write-back slot turn. The ask
lasts until the walk's next install that needs no slot (it took one, its
victim became clean or changed, or the victim is held or waits for an
advance) or until the walk ends. The turn has one owner at a time and is
granted in round robin over the 4 walk slots, so a walk that keeps asking
sees at most 3 others granted the turn before it. While it is held, every
other operation (installs and leaf evictions) takes a tree-line slot only
while two are free. The slot that frees next at a memory answer is
therefore left to the owner, which takes it at its next try, because a walk
retries its install 8 cycles after a failed one. The turn also ends at
reset. It never blocks other operations for good, because they still
take slots while two are free. The assertions ``owner_grant_bound`` (at
most 3 grants to others) and ``owner_asked`` (the owner still needs a slot)
of the round-robin owner ``u_wb_turn``, and ``exec_wb_owner_unheld`` in
``ang_tree_exec``, check this in every tree and top-level test.

A MAC-line allocation (a fill, a block MAC write or a buffered store) whose
victim is dirty needs one of the 2 MAC-line write-back slots. Each slot
frees when memory answers, and normally the allocation that tries first
takes it. Ten allocators can wait for a slot: the 4 walk slots, the fill
unit, the block MAC writes of the 4 tree-line write-back slots and the store
buffer. An allocator needs a slot from a try that found none, while a slot
was all that kept it from evicting its victim, until its next try that
needs none (it took one, or its victim became clean, changed or is held) or
until it leaves (its walk or write-back slot ends, or the fill unit has no
fetched line left). One that has needed a slot for 256 cycles
(``MacClaimWait``) asks for the MAC-line slot claim. The claim has one owner
at a time and is granted in round robin over the 10 allocators, so one that
keeps asking sees at most 9 others granted the claim before it. While the
claim is held, every other allocation takes a MAC-line slot only while two
are free. A retry from the failed-write-back buffer keeps its place ahead of
every allocation, but it takes a slot only while no other retry holds one.
The owner therefore takes a slot at its first try after the second slot
that no retry held has freed since the grant, or earlier. A slot frees at
the memory answer to its write, or after the restore operation of a line
whose write failed twice. The claim ends at the owner's next try that needs
no slot, when the owner leaves, and at reset. The wait of 256 cycles keeps
the claim out of normal traffic, where a wait ends at the next memory
answer. The assertions
``owner_grant_bound`` (at most 9 grants to others), ``owner_asked`` (the
owner still needs a slot) and ``owner_waited`` (it has needed one for
``MacClaimWait`` cycles) of the round-robin owner ``u_mac_claim``, and
``exec_mac_owner_unheld`` and
``exec_mac_others_two`` in ``ang_tree_exec``, check this in every tree and
top-level test. ``test-tree-mac-claim`` counts the slots that free after an
allocator has needed one for 260 cycles and fails past 22, which is 2 for
each of the 11 claims that can end before the allocator takes a slot (the
test injects no write errors, so no retry takes a slot).

A set can have every way held or pinned (children, a fill in flight, the
lines of a first initialization) or dirty with no write-back slot free. An
install into it takes no way and its walk tries again 8 cycles later. Only
one walk installs at a time, the one that holds the install token, and only
that walk reserves children counts. Its own lines in one set are its pinned
parent and the lines of its path below it, at most 8, which is the number of
ways. With a 1 KiB cache and a 64 GiB range one path takes every way of the
tree bank. No other tree line comes in meanwhile, and every other line of
the set leaves or unpins without an install. Holds end at replays, which need only the pipeline's issue port or, for a
read that keeps its walk's hold, an MSHR that no walk owns. Write-back slots
free when memory answers or, for a MAC line that failed twice, after one
restore operation. A line pinned by children unpins when its descendants
leave, and the unit evicts leaves of every set in turn.

The install token passes in round robin over the 4 walk slots, starting
after the slot that held it last. It goes to a walk that waits for it in its
pin phase or to a restarted walk that can be admitted in that cycle, because
a restarted walk takes the token at its admission. A restarted walk that is
passed over is not admitted in that cycle. A first initialization takes the
token only while no other walk holds MSHRs, which a walk in its pin phase
does, so it never takes the token past such a walk. A walk that waits for the
token therefore sees at most 3 other walks take it before it does. The bound
is in grants, not cycles, because each holder keeps the token until its walk
ends. Before this rule the token went to the lowest-numbered waiting slot, and
``test-tree-token-turn`` saw one walk passed over 7 times (at most 2 with
the rule). The assertions ``walk_token_turn_bound`` (at most 3 grants to
others) and ``walk_token_turn_order`` in ``ang_tree_walk`` check this in
every tree and top-level test.

A walk takes the counter of its topmost line from the cached parent at its
probe. When another walk installs a line of its path at or above its first
level after that, the line can turn dirty and be written back under a newer
counter before this walk fetches it. Such a walk is marked overtaken, and a
check of it that fails starts the walk over with a new probe, as for a walk
whose line left the cache, instead of counting toward fault 2
(``test-tree-restart-install-long``).

From the cycle after an install of the token holder finds no way until one of
its installs is taken, or until the walk starts over or ends, no hold starts
anywhere in the cache. The rule covers every set, because a held block in
another set keeps its parent pinned and so can keep a way of the install's
set. A walk whose level-0 probe finds its block cached gets a conflict and
probes again 8 cycles later, and a CtrRead that hits its block and would start
a MAC-line fill waits instead for the next walk, fill or write-back end. A
read that keeps its walk's hold may still hand that hold to its fill, and a
read may still join a fill in flight. The owner of the MSHR reservation may
also start its fill while the reservation keeps the last available MSHR,
because reads that keep a walk's hold can need that MSHR. A read turned away
by this rule does not ask for the reservation, so the owners during one wait
are reads that asked before it, at most 64. The install therefore waits only
for the holds that it found and those of such owners, each of which ends at
the replays of the operations that its walk or fill woke (a fill's hold after
memory answers the fill), for leaves to leave and for a write-back slot under
the write-back slot turn. Before this rule a new hold could start on a cached
block at any time during the wait, and reads that kept starting fills on one
block kept a walk from installing for as long as they went on
(``test-tree-install-hold``, 7,641 cycles before the rule and 82 after it).
The assertions ``hold_install_wait_fill`` and ``hold_install_wait_walk`` in
``ang_tree_hold`` check that no other hold starts, and
``walk_install_wait_token`` in ``ang_tree_walk`` that only the token holder
waits in this way. The rule does not cover the holder's fill of its MAC line,
after its installs, so that fill can wait while reads keep starting MAC-line
holds in its set. That wait has no bound.


The one hold that lasts until an install is that of a first initialization on
the blocks of its group, its level-1 node and the level-2 node above. That
walk therefore takes the token before its first drop and keeps it until it
ends, restarts included, and its holds start only then. It takes the token
only while no other walk holds MSHRs and no line of its group is in flight.
From its first drop request until it takes the token only walks of its group
and the token holder are admitted, and while it holds the token no other walk
is, so it never waits for MSHRs held by walks that wait for the token. The
token holder is exempt, because a first initialization that holds the token is
admitted only after its drops, and a second one of another group that starts
its drops meanwhile would otherwise hold back that admission while it waits
for the token (``test-tree-init-pair``, assertion
``walk_init_token_unblocked``). A walk held back in this way neither takes nor
keeps the admission claim. A walk that starts over during its installs gives
back the count that its last installed line holds for the next level
(``test-tree-restart-install``, which checks every count once the unit is
idle). Without these rules a walk that needed the way of the level-2 node
waited for the first initialization, which waited for the token
(``test-tree-deep-set``, ``test-tree-deep-set-small``). The assertions
``walk_init_token_alone`` and ``walk_init_token_kept`` in ``ang_tree_walk``
check the token rule.


The issue stage takes advances, walk operations and write-back operations
ahead of the rest, in that order, with three exceptions. A write-back
operation that was passed over for a walk operation goes ahead of the walks
at its next chance. Without it, a walk fill that retries into a full MAC set
takes every free cycle of the MAC bank, and the write-back operation, with
the restore that would free a MAC write-back slot for that fill behind it,
never issues. Among the write-back slots a restore goes first, because it
always completes. The buffered store at the head of the store buffer goes
ahead of the walks and write-backs while the store buffer holds the
MAC-line slot claim and a MAC-line slot is free. Otherwise a fill that the
claim holds back, retrying each time the MAC bank frees, would keep the
claim owner from issuing.

Likewise, a replay that waits at the issue stage while another operation
takes a bank's tags (a MAC-line fill, a block MAC write, a buffered store or
an install) gets the turn. From the next cycle until the replay issues, only
advances and the replay itself are issued, so no other operation can make
the tags busy again, and the replay issues within 116 cycles of the cycle
that gave it the turn.

The figure follows from the advances. A chain of advances starts when a
clean line turns dirty (a counter write, or a line installed again from the
failed-write-back buffer), and each advance that dirties a clean parent
queues one for the parent's parent, so a chain has at most 8 advances
(levels 1 to 7 and the root). The queued advances and the operations in
stages 1 to 3 that will queue one are at most 7. An operation that can
start a chain issues only while the queue holds at most 3, which with itself
and the 3 operations ahead of it makes 7, and an advance that issues leaves
the queue. At most 7 chains are therefore open when the turn starts, none can
start during it, and at most 56 advances issue before the replay. The
replay waits at most 4 cycles for the tags, and after that only in a cycle
in which an advance issues or in which the advance at stage 3 writes the
tree bank while its write buffer is busy, which is at most once for each
advance. This gives 4 + 2 x 56 = 116 cycles. The longest turn in the tree
unit tests and the top-level tests of the cache was 9 cycles. The assertion
``issue_replay_turn_bound`` in ``ang_tree_pipe_issue`` checks the bound,
``issue_advance_chains`` the 7 open chains, and ``issue_turn_only_replay``
that nothing else issues meanwhile
(``test-tree-replay-turn``). The replays that end the holds on a full set are
user operations, and fills, writes and installs that retry into that set
keep its tags busy for 4 cycles at every try. A user operation reads a tag
only when it is free, so under strict priority it would never issue and the
holds would never end (``test-top-block-mac-fill``).

MSHRs
~~~~~

The 16 MSHRs hold the lines of verify walks and MAC-line fills, with their
fetched data in a register file. Operations that miss on one counter block
join that block's walk, and reads that miss on one MAC line join its fill,
including a fill allocated by the operation one stage ahead in the previous
cycle. A walk is admitted only when MSHRs for all its lines are free (one
more while a read keeps a walk's hold or holds the MSHR reservation, and
the need of another walk that holds the admission claim, see Held lines) and
none of them has an MSHR or a write-back in flight. A read that gets an error response is
issued once more.

An MSHR is available when it holds no walk line or fill and no parked
operation waits for it or keeps the line it brought in. A fill ends at the
install of its line, which wakes the reads that joined it, and its MSHR is
released then but stays unavailable until those reads have replayed. The
free counts in the rules above are counts of available MSHRs. A fill and a
walk are never allocated in the same cycle. The fill goes first, and the
walk is admitted in a later cycle against the count left after it. Every
MAC-line fetch of a read, a retried read or a sweep read is a fill and
follows the fill rule. The first and later initializations fetch through
walks, and a walk's own MAC line is one of the lines it is admitted with,
so it follows the walk rule.

A walk fetches all its missing lines at once when the parent counter of its
topmost line is not zero, and fetches nothing when it is zero. A lower line
whose counter in its fetched parent turns out zero is taken as all zero, and
its fetched data and any error response for it are ignored. Memory can
therefore see reads of metadata lines that were never written. The lines are
checked top down in the tag unit and installed one walk at a time, top down,
only after all of them have passed. A walk whose check fails starts over once
from its first lookup, and fails with fault 2 the second time. A walk also
starts over when another walk's install pushes out a line it has fetched, or
when its topmost line's parent has left the cache before the install. A walk
that has started over keeps the install turn from its admission to its end.

Round-robin owners
~~~~~~~~~~~~~~~~~~

The walk-slot and context turns, the write-back slot turn and the MAC-line
slot claim are instances of one module, ``ang_tree_owner``. It holds one
owner at a time, granted by ``ang_rr_arb`` among the requesters that ask,
and the owner keeps it until its ask ends. The asks of the park's turns come
from the park, and an update of the owner that does not keep its ask ends
the turn. The write-back turn and the MAC-line claim keep the needs of their
requesters themselves. A need starts at a try that found no slot, and ends at
a try that needs none or when its requester is no longer active. A requester
whose need ends in a cycle is not granted in that cycle.

==================  ==========  ==================================================
port                direction   use
==================  ==========  ==================================================
``request_i``       in          asks of the user, read only without ``TrackNeed``
``active_i``        in          requesters still present, whose needs can last
``update_valid_i``  in          a try or update of one requester
``update_idx_i``    in          the requester tried or updated
``update_need_i``   in          the requester still needs the resource afterwards
``valid_o``         out         the turn is held
``owner_o``         out         the requester that holds it
==================  ==========  ==================================================

====================  ======================  ==================  ====================
parameter             walk-slot, context      write-back slot     MAC-line slot claim
====================  ======================  ==================  ====================
``Num``               64 (``ParkDepth``)      4 (walk slots)      10 (allocators)
``TrackNeed``         0                       1                   1
``Wait``              0                       0                   256 (``MacClaimWait``)
``GrantUpdated``      0                       1                   1
====================  ======================  ==================  ====================

``Wait`` is the number of cycles that a need must have lasted after its
first before it asks, and ``GrantUpdated`` at 0 keeps the grant from an
entry that is updated in the same cycle. The module's assertions hold in
every instance: ``owner_grant_bound`` (a requester that keeps asking sees
at most ``Num`` - 1 grants to others), ``owner_asked`` (the owner still
asks), ``owner_waited`` (with a wait, the owner's need has lasted ``Wait``
cycles) and ``owner_known`` (the owner is below ``Num``). The proof
``formal-tree-owner-*`` and the testbench ``tb_tree_owner`` are described in
Formal proofs, Round-robin owners.

ang_crypto_share
----------------

The tracker and the tree share the pad lane and ``ang_mac``. Requests are
granted round-robin. Tree requests use Ki only, so their pad results return
exactly 11 cycles after the handshake and their MAC results 2 cycles after,
and the share routes each result by a record of its issue cycle, with the
tags passed through unchanged.

ang_mem
-------

The unit is the AXI4 manager. It arbitrates bypass bursts and the line
requests of the data, metadata and re-encryption classes onto ``m_axi``, and
routes each R and B beat by the class tag of its ID into a queue of that
class. Every R beat (valid, ID, data, response and last) and every B response
is captured in a port register first, and the class routing, the release of
the write ID and every client see the registered beat one cycle after it was
on the pins. The readies of ``m_axi`` AR, AW and W reach only registers in
the unit's output slices, so no ``m_axi`` input has a combinational path into
another unit. The metadata and re-encryption classes share the cap of
``MDCAP.SHARE``, counted against waiting bypass and data requests. Each
address channel has its own arbiter (``u_ar_arb``, ``u_aw_arb``), a round
robin over three slots: bypass, data, and one slot for both capped classes.
Inside their slot the two capped classes take turns, whatever is granted to
the other classes in between. The arbiters take the share from a register,
one cycle after ``cfg_i`` changes, so no request ready depends on ``cfg_i``.
Every request ready follows the arbitration of its cycle and depends on the
valids of all classes, a path with a split of its own (Layout, Unit
boundaries).

A request that stays up is granted within a bound of accepted grants to
other classes, at every share and on both channels. The cap holds the capped
slot back for at most 15 grants, and the round robin then passes it over at
most once more. A capped class that has lost its turn waits for this twice,
around one grant to the other capped class.

==========================  ===================================================
assertion                   check
==========================  ===================================================
``arb_wait_bounded``        a bypass or data request sees at most 2 grants to
                            other classes before its own
``arb_meta_wait_bounded``   a metadata or re-encryption request sees at most
                            33 grants to other classes before its own
``arb_capped_turns``        a capped class that keeps requesting sees the
                            other capped class granted at most once
``arb_share_kept``          no capped grant while a bypass or data request
                            waits and ``SHARE`` such grants are among the last
                            15
==========================  ===================================================

The bounds and the turns are proved by ``formal-mem-arb`` (Formal proofs),
and the bound of 33 is reached by its cover task.

The tracker is the client of both the data and the re-encryption class. It
sends sweep reads from a one-line register, which takes a read in a cycle in
which no new data read is offered, and sweep writes from a store of 16 lines.
A line stays in the store from its commit to its last B, and a line whose
first B is an error is sent once more from there. Every sweep line in flight
holds one of the 16 tags of ``ang_reenc`` until its last B, and the store
therefore never fills. A sweep request held back by the share never
holds up a data request. Read data of both classes goes into one path,
because both queues pass the registered beat on in the cycle it leaves the
port register and ``m_axi`` R delivers one beat a cycle. The tracker takes one B a cycle from the two
classes, data first. The port delivers at most one B a cycle to the two
queues together, so neither fills while the tracker drains one a cycle.

=============  =====  ========================================================
queue          depth  output
=============  =====  ========================================================
R, each class  2      falls through, so the client sees a beat one cycle after
                      it was on ``m_axi`` R
B, each class  4      registered
=============  =====  ========================================================

A beat is taken from ``m_axi`` R or B only when every queue of that channel
has room for the beat in the port register and one more, so
``m_axi_rready_o`` and ``m_axi_bready_o`` depend on no input and a registered
beat always finds a place. A queue that the registered beat does not go to
needs room for one.
The memory returns one stream of beats for all classes, and a full queue
holds up every class behind it. That is safe only under the following rule.

Every engine read and write must have room for its response reserved when it
is issued, in the client's own tracker, MSHR or sweep entry, so that the
client never needs another memory response before it can take this one. A
client whose response waited on a later beat would deadlock the port. An
engine client holds its read response ready (``data_rd_rsp_ready_i``,
``meta_rd_rsp_ready_i``, ``reenc_rd_rsp_ready_i``) high while it has a read
outstanding, and takes read data in the cycle it is offered. It may hold off
a write response for a few cycles for reasons of its own, as the tracker does
when it takes one B per cycle, but its B queue must never be full while a
beat waits on ``m_axi`` B. Only the bypass queues can hold up the port, and
they drain as the initiator takes its responses on ``s_axi``.

=========================  ====================================================
assertion                  check
=========================  ====================================================
``engine_rd_rsp_ready``    an engine class's read response ready is high while
                           a read of that class is outstanding on ``m_axi`` or
                           its response is offered
``engine_r_room``          every engine R queue has room for the registered beat
                           and one more while ``m_axi`` R is valid
``engine_b_room``          every engine B queue has room for the registered
                           response and one more while ``m_axi`` B is valid
=========================  ====================================================

ang_reenc
---------

The unit sweeps overflowed pages. ``ang_tree`` raises ``sweep_start`` with
the page and its context when a minor overflows, and the unit sends one
``IntSweepLine`` operation for each of the page's 64 lines to the tracker's
sweep channel. The tracker runs each as a write-class operation and answers
on ``sweep_rsp`` once the line's last B has returned, or at once when the line was
already swept or failed its check. When the last line of a context has its
answer, the unit raises ``sweep_done`` with the context for one cycle and
the tree frees it.

======================  ==========  ===============================================
port                    direction   use
======================  ==========  ===============================================
``cfg_i``               in          table region, to mark table lines
``sweep_start_*``       in          valid/ready, ``sweep_start_t``
``sweep_swept_i``       in          swept bits of both contexts, from the tree
``sweep_done_valid_o``  out         one cycle, with ``sweep_done_ctx_o``
``sweep_req_*``         out         valid/ready, ``int_req_t`` with op IntSweepLine
``sweep_rsp_*``         in          valid only, ``int_rsp_t``, tag as sent
``idle_o``              out         no context busy
======================  ==========  ===============================================

Both contexts are served side by side. Lines of a context are sent in
address order, and responses may return in any order. A line whose bit in
``sweep_swept_i`` is set when its turn comes is counted as answered and not
sent.
The unit reads the bits of a context from the cycle after its start, so the
tree must show the new context's bits by the time it offers ``sweep_start``,
and never the bits left over from the context's previous sweep.

Each context keeps the ``key`` of its ``sweep_start``, and every line of the
context carries it in the request's ``key`` field. The tracker runs a sweep
line of a data page under that key as a counter-mode line and looks up no
policy, so a table write that waits for the sweep never holds it up, and a
contained or retiring key ID does not stop it.

The two contexts share the 16 tags of ``IntTagWidth``, so at most 16 lines
are in flight, and a line waits for a tag when all are in use. The unit
ignores the data and fault of a response, because the tracker logs a line
that fails its check. ``table_line`` is set on every line of a page that lies
in the table region (from ``cfg_i.table_base`` up to, but not including,
``cfg_i.table_limit``), and ``data`` and ``strb`` of a request are zero.
``sweep_done`` is raised two cycles after the context's last response, or
after its last unsent lines are found swept, and a cycle later when the other
context ends in the same cycle. The context is free in the ``sweep_done``
cycle, so ``sweep_start`` can name it again in that cycle.
``sweep_start_ready_o`` is low in reset and high otherwise. The tree must
never offer a start for a busy context, which it cannot do because it frees
a context only on ``sweep_done``. The assertion ``sweep_start_ctx_free``
checks this on the input side. ``idle_o`` stays low until the ``sweep_done`` cycle has
passed, and ``STATUS.IDLE`` includes it and the tree's ``idle_o``.

The command engine reads the tree's ``sweep_busy_o``, ``sweep_page_o``,
``sweep_key_id_o`` and ``sweep_keyed_o``, which show a context from the cycle
of its overflow. A page initialization waits while a context sweeps its page,
and ``KEY_RETIRE`` zeroizes its slot only once no context holds its key ID.
