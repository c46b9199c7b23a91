Design review
=============

Before design work started, the plan was given, with the requirements and
nothing else, to reviewers who had no part in writing it. They worked concrete
cases through it step by step (operations that meet on the same state, full
queues, errors and resets in mid-operation), recomputed its budgets, and
reported only faults they could show with a failing case. Rows 1 to 13 come
from that review. The revised plan was reviewed again in the same way, which
gave rows 14 to 18. The contracts between the tracker, the tree, the sweep
unit and the shared pad lane were reviewed in the same way before those units
were wired, which gave rows 19 to 27. The later changes (sweeps run from the
key kept in their context, sweep traffic on the re-encryption class, and the
tracker's second launch path) were reviewed in the same way, which gave rows
28 to 31. Rows 32 to 37 record faults found later by tests and by reading
the design. The rules that those fixes brought in (held lines, MAC lines in
the failed-write-back buffer and the AES-128 lane turn) were reviewed in the
same way from the unit contracts alone, which gave rows 38 to 42. Two of
those findings did not hold against the RTL, and their rows keep the test
that shows it. Row 43 is a fault that a test found after that review. Rows
44 to 47 are the cases worked through for the rules that bound the remaining
waits of the metadata cache. Those rules were then reviewed in the same way
from the unit contracts alone, which gave rows 48 to 50, and the review's
recount of the replay turn changed the bound of row 45. Rows 51 to 56
record faults found later by tests and by reading. Row 57 is a fault found
in code review of the RTL. Its fix, the registered memory response, was
reviewed before its RTL in the same way, by working the read path's cases
through the new pipeline (back-to-back beats of different modes and key
sizes, retried and dropped reads, memory errors, reset in mid-burst), which
gave rows 58 to 63. Rows 64 to 67 record faults found while checking the
block's pins and by reading the remaining waits of the metadata cache. Rows
68 and 69 are the last two waits of the metadata cache that had no bound, and
row 70 records paths found by the unit boundary check of ``ang_tree``. Row
71 is a fault found by a longer run of an existing test. Rows 72 to 79
record faults found later by top-level cases worked at the ports, and row 80
one found by reading the constraints. Row 81 is a fault found by top-level
cases at random and crafted lines. Its fix, the fully associative lock
table, was reviewed before its RTL in the same way from the plan alone,
which gave rows 82 to 85. The fixes of rows 72 to 85 were checked by the tests
named in the last column and by the unit contracts' assertions, and were not
given the reviewers' reading from the contracts alone.
Every fix below has been adopted in the design, except for row 69, which
stays open, and row 84, which has none, and the rules that can be
seen at the ports are stated in the interface specification. The last column names the test or run that covers each row,
or says that none does yet.

.. list-table::
   :header-rows: 1
   :widths: 4 30 12 42 12

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Fifteen counter-block misses each hold an MSHR. Each verify walk then
       needs one more MSHR for its level-1 node, none is free, and no walk
       finishes.
     - high, deadlock
     - A verify walk is admitted only when MSHRs for its whole missing path
       are free, and it keeps them until it completes.
     - protocol model (``make model``); ``test-tree-mshr-full`` (16 metadata reads outstanding); top level: ``test-top-mcache-thrash`` and ``test-top-metadata-pressure`` (16 metadata reads in flight at ``m_axi``)
   * - 2
     - The only victim in a set is a dirty counter block whose parent and
       grandparent were evicted. Its write-back needs a walk over several
       levels with one reserved MSHR while user fills hold the others.
     - high, deadlock
     - When a clean line becomes dirty, its parent's counter advances at once,
       up to the first dirty ancestor. A parent with dirty children stays
       cached until their write-backs return OKAY, so a write-back never needs
       a fill.
     - protocol model (``make model``); ``test-tree-dirty-set`` and ``test-tree-evict-parent`` (1 KiB cache); top level: ``test-top-dirty-evict`` and ``test-top-metadata-pressure`` (counter blocks and nodes written back while a write under their parent is in flight)
   * - 3
     - Protected write bursts from one initiator and a bypass write from
       another. The bypass AW reaches memory first, and its W beats sit on
       ``s_axi`` W behind protected beats that wait for trackers which cannot
       free.
     - high, deadlock
     - ``ang_front`` hands a bypass AW to ``ang_mem`` only when its W beats
       are next on ``s_axi`` W, and the burst is then sent without a break.
     - ``test-top-bypass-interleave`` and ``test-top-long-bursts``
   * - 4
     - A sweep reads an unswept line, a user write to it passes the
       write-after-read check and commits under the new counter, and the
       sweep's separate write then puts the old data back.
     - high, lost write or counter reuse
     - Each sweep line is one write-class operation that holds the line lock
       from its read to its commit, and it marks the line swept in the same
       metadata operation as its counter write.
     - pipeline model (``make model``); ``test-top-sweep-traffic``; ``test-top-sweep-random``
   * - 5
     - A counter-mode read fails its MAC check after its tracker is released,
       a waiting write to the line commits, and the retry checks the new data
       against the old counter.
     - medium, false error and containment
     - A read keeps its line lock until its check passes, and a retry runs
       the counter and MAC lookups again on a reserved retry tracker.
     - minimal build: ``test-top-write-once-retry-minimal``. Counter mode: ``test-top-counter-retry-write``
   * - 6
     - The read of a partial write fails its check twice, the write merges
       into the returned zeros and commits a fresh MAC, so the tampered line
       becomes valid. A sweep does the same.
     - high, tamper accepted
     - A failed read inside a read-modify-write drops the write with SLVERR.
       A sweep leaves a failing line unwritten, marks it swept and logs it.
     - write-once and table lines: ``test-top-tamper-write``. Sweeps: ``test-top-sweep-tamper``
   * - 7
     - On a write-once page the attacker restores the ciphertext and tag of
       initialization and clears the written flag, and the read returns
       zeros. In the minimal build a replayed table line turns a tenant page
       back to bypass, and the tenant's writes leave in plaintext.
     - high, security
     - Default build: a write-once line's written state is its minor, covered
       by the tree and bound into its tag. Minimal build: bypass pages are
       refused inside the protected range, and the specification states that
       this build does not catch replay.
     - minimal build: ``test-top-replay-minimal`` and ``test-top-attacker-minimal``. Default build: ``test-top-replay``, ``test-top-attacker`` and ``test-top-counter-replay-data``, ``-block`` and ``-subtree``, and ``test-top-replay-subtree-root`` (the replayed top-level node is fetched, so only the root can catch it)
   * - 8
     - A top-level node's write-back gets an error B, the root's update
       commits anyway, and every later walk through that node fails as
       tampering that cannot be cleared.
     - high, requirement unmet
     - A write-back entry and its parent's pin are held until an OKAY B. An
       error B is retried once, and a second failure is handled as in row 17.
     - protocol model (``make model``); ``test-tree-write-errors`` (a counter block and a level-3 node); top level: ``test-top-writeback-error`` (a counter block) and ``test-top-node-meta-errors`` (a level-1 node)
   * - 9
     - XTS writes at 0.95 lines per cycle need a read and a write in the same
       cycle on single-port write-buffer and key macros.
     - high, target unmet
     - Arrays with a read and a write per cycle use one-read one-write
       register-file tiles. The keys are split into a data-lane RAM and a
       pad-lane RAM.
     - ``test-top-perf`` (XTS write throughput)
   * - 10
     - AES-256 XTS writes hold a tracker for about 35 cycles from allocation
       to issue, so 0.95 lines per cycle needs 33 trackers against 32.
     - high, target unmet
     - A write commits, and releases its tracker, when it enters the data
       lanes. Its line lock is held until the ``m_axi`` B.
     - ``test-top-perf`` and ``test-top-perf-aes256-notree``
   * - 11
     - The XTS response path as first planned takes 14 cycles (key read,
       whitening, tracker and front registers), so the first beat comes 16
       cycles after memory against a target of 14.
     - high, target unmet
     - The key RAM is addressed from RID in the port cycle, whitening has its
       own stage, and the last round drives the ``s_axi`` R register with
       selects computed a cycle earlier. Row 57 replaces the first two parts:
       the beat is registered at the port, and the whitening joins the first
       round.
     - ``test-top-perf`` and ``test-top-perf-aes256-notree``
   * - 12
     - Decode, a hazard compare against 176 entries, allocation, arbitration
       and ID mapping in one cycle take longer than 2.35 ns.
     - high, timing
     - A read is issued before its hazard result and issued again after the
       older write's B if the check hits. Hazards live in a set-associative
       line-lock table, and free-list heads are computed a cycle ahead.
     - ``test-top-read-after-write``; timing by ``make synth-unit``
   * - 13
     - A write-once or table line needs two blocks on the single pad lane, so
       such lines cannot run at one per cycle.
     - medium, throughput
     - The specification states half a line per cycle for write-once and
       table lines. No target depends on them.
     - ``test-top-write-once-perf-minimal``
   * - 14
     - Four table walks are busy. Eight reads whose lines share the lock set
       of a fifth walk's table line take all eight ways while they wait for
       their policy, and the fifth walk finds the set full. Sweeps can be
       blocked the same way.
     - high, deadlock
     - Walks, sweep lines and commands take lock entries from pools of their
       own (8, 32 and 32 of the 256 entries), and user operations take only
       the 184 entries of the user pool.
     - pipeline model (``make model``) and ``test-top-walk-lock-sets``
   * - 15
     - A memory write on an XTS page fails after the burst's B was sent as
       OKAY, and later reads return the old data with no error.
     - high, silent data loss
     - A protected burst's B is sent only after every line has its ``m_axi``
       B, and it is SLVERR if any line failed or was dropped. The B-order
       list holds about 100 outstanding lines (128 entries), while trackers
       are still released at commit.
     - ``test-top-write-error``
   * - 16
     - A counter block is written back while its page's first MAC line has a
       fill outstanding. The counter block's MAC goes to memory, the fill
       then installs the older MAC line over it, and the next verify of the
       counter block fails.
     - high, false error and containment
     - While the MAC line has a fill outstanding, the counter block's MAC is
       held and merged into the line as it is installed, and is not written
       to memory.
     - protocol model (``make model``); ``test-tree-write-errors``; top
       level: ``test-top-block-mac-fill``, which reached the case (about one
       write-back in twelve left during its MAC line's fill) until a fill
       began to hold the block of its read (row 34). It no longer reaches
       the case and is listed as failing, because the case can no longer
       occur. A block is written back only after an install or an eviction
       has taken its way as a dirty victim, and its first MAC line is
       fetched only by a read's fill or by a walk of the block. A read
       allocates that fill only while its block is cached, and the fill
       holds the block's way from the allocation until the reads it woke
       have replayed, which is after the data has returned. A walk fetches
       the MAC line only for a block it found missing, is admitted only when
       no write-back of the block is in flight, and installs the block only
       after all its fetches have returned. While a write-back of the block
       is in flight the block is not cached, so no read can start a fill of
       the MAC line. Retried reads and sweep reads fill as reads do, a walk
       that starts over fetches as a walk does, writes and stores never
       fetch a MAC line, and a first initialization drops the blocks of its
       group without writing them back. The argument rests on the held-way
       rule, which is proved one unit at a time.
   * - 17
     - A metadata write-back fails twice and the line is kept in its set,
       pinned, for good. Enough such lines fill a set, and every later fill
       into that set waits forever.
     - high, deadlock
     - After the second failure the line moves, with the MAC it was written
       with, to a four-entry failed-write-back buffer outside the cache sets,
       where lookups still find it. The plan had the buffered line keep its
       parent pinned. That pin never clears, and neither does any dirty
       ancestor above it, so failed counter blocks of pages 64 MiB apart pin
       their level-1 to level-3 nodes, up to twelve lines in one set of the
       8-way cache when sets follow the low bits of the line index. The
       buffered line therefore releases its parent, whose counter for it
       already matches the buffered copy, and moves back into the cache when
       it has to change. When the buffer is full the line is dropped, a
       metadata write error is logged, and its stale copy fails its next
       check and is reported. Row 8 stays fixed while the buffer has room.
     - protocol model (``make model``); ``test-tree-write-errors`` and ``test-tree-write-errors-full``; top level: ``test-top-writeback-buffer-full`` and ``test-top-node-meta-errors`` (a level-1 node served from the buffer and taken back into the cache)
   * - 18
     - A MAC line is corrupted on its way into the cache. The retry after the
       MAC mismatch reuses the cached bad MAC, so the retry fails as well and
       every line of the group fails until the MAC line is evicted.
     - medium, false error and containment
     - A retry fetches the MAC line from memory again and replaces every MAC
       not updated since the fill. The cache keeps a dirty bit per MAC field
       and writes back only the dirty fields.
     - minimal build, where MAC lines are not cached: ``test-top-write-once-retry-minimal``. Metadata cache: ``test-tree-mac-replay``; top level: ``test-top-mac-fill-corrupt``
   * - 19
     - A write to a swept line of a page under sweep would overflow the page
       again and waits for the sweep while it holds the line's lock. The sweep
       then reaches that line and waits for the same lock.
     - high, deadlock
     - The tree shows each context's swept bits, and the sweep unit sends no
       operation for a swept line. A parked write is also offered again when
       its page's counter block changes, not only when a context frees.
     - ``test-tree-overflow`` and ``test-top-sweep-overflow-again``
   * - 20
     - Reads of a polled line keep at least one shared lock held at all
       times, and a write to that line waits for ever. Sweep lines starve
       the same way.
     - high, deadlock
     - A write-class operation that waits for readers is recorded in the
       line's lock entry, and a later read treats it as a write-class holder.
     - ``test-top-hot-read`` (its second phase mixes writes into the hot reads) and ``test-top-polled-line`` (a write and a sweep on a line polled from four initiators)
   * - 21
     - A table write waits for a sweep context while it holds its table line,
       and the sweeps need a policy walk of that line.
     - high, deadlock
     - The sweep context keeps the page's key ID, key size and the policy's
       ``contain`` bit from the overflowing write, and sweep lines run from
       that copy without a policy lookup, so containment never stops a sweep.
       Key retirement zeroizes the slot only when no context holds its key
       ID, counted from the cycle of the overflow.
     - ``test-top-sweep-retire``, ``test-top-sweep-tamper-contain`` and
       ``test-top-sweep-table-write``
   * - 22
     - Page initialization runs while the page is under sweep. A sweep line
       that read the old counter commits under the page's new major with
       minor 0, which the zero-fill then uses too.
     - high, counter reuse
     - The command engine waits until no context holds the page. For the
       other pages of a ``PAGE_INIT_FIRST`` group the tree orders both in the
       one pipeline stage that decides them. ``CtrInitFirst`` waits while a
       context holds a page of its group, and no context starts in the group
       while that ``CtrInitFirst`` waits or its walk runs. Sweep lines do not
       wait for a page's initialization hold.
     - ``test-top-sweep-page-init`` (``PAGE_INIT_NEXT``) and ``test-top-sweep-init-first`` (``PAGE_INIT_FIRST`` beside an overflowing sibling)
   * - 23
     - ``PAGE_INIT_FIRST`` races a sibling page's zero-counter walk over the
       same level-1 node, and the walk installs zeros over the fresh node.
     - high, false error or replay accepted
     - ``CtrInitFirst`` waits until no walk of its node's group and no
       write-back of the node or its counter blocks is in flight, and every
       operation on a page of the group waits while it runs.
     - ``test-tree-init-first``; top level: ``test-top-init-first-race``
   * - 24
     - A sweep line fails its check, and a tracker that marks it swept with
       ``CtrSweepCommit`` must then store a MAC over the tampered line.
     - high, tamper accepted
     - A failing sweep line gets no counter operation and no MAC store. It
       stays unswept and, once the context frees, fails under the new major.
     - ``test-top-sweep-tamper``
   * - 25
     - The sweep's data read gets one memory error, and the line can never be
       read again once the context frees.
     - medium, lost write
     - The sweep's data read is retried once, and a pass on the retry
       advances ``RETRY_COUNT``. A second error is logged as type 3 with
       cause write.
     - ``test-top-sweep-read-error``
   * - 26
     - A MAC line sits in the failed-write-back buffer, and a retry's refetch
       replaces its fields with the older copy in memory.
     - medium, false error
     - A MAC line whose write-back fails twice stays in the cache with its
       fields dirty, so a retry's refetch keeps them. A retry never refreshes
       a line held in the failed-write-back buffer.
     - ``test-tree-write-errors``; top level: ``test-top-mac-buffer-retry``
   * - 27
     - A write accepted before ``PAGE_INIT_NEXT`` takes its counter after the
       new major is installed, and the zero-fill then writes the line under
       minor 0 while its minor is 1.
     - medium, false error
     - Already fixed: the command's fence waits for every request accepted
       before it, and the page's new accesses wait while it runs.
     - ``test-top-page-init-xts``, ``test-top-page-init-write-once`` and ``test-top-page-init-counter`` (fence)
   * - 28
     - ``PAGE_INIT_FIRST`` waits for a sweep of a sibling page. A write to
       another sibling overflows and waits for the ``CtrInitFirst``. The
       sweep ends, the write is offered first and parks again, the walk then
       resets the group, and nothing offers the write again, so it never
       completes.
     - high, deadlock
     - Every operation parked on a context is offered again in the cycle
       after the ``CtrInitFirst`` leaves its wait, and then waits for the
       walk of its group. After a passed walk its page is uninitialized
       (type 12). After a failed walk it takes the walk's fault.
     - ``test-top-sweep-init-first`` (passed walk) and
       ``test-top-sweep-init-first-fail`` (failed walk)
   * - 29
     - A table write overflows a table page. Its sweep copies a key ID that
       table lines do not have, a metadata error during the sweep contains
       that key ID, and ``KEY_RETIRE`` of it waits for the table sweep.
     - medium, false containment
     - A context started by a table line holds no key ID. Its failures are
       logged as type 13 with no key ID and contain nothing, and
       ``KEY_RETIRE`` never waits for it.
     - ``test-top-sweep-table-write`` (a table page overflows beside two
       sweeps), ``test-top-table-sweep-fail`` (a tampered line of a table
       page under sweep) and ``test-top-sweep-table-fail`` (the same with
       the sweep's reads held while ``KEY_RETIRE`` runs; it failed while the
       command fence still counted a table page's sweep lines)
   * - 30
     - A sweep line's data write gets an error B after its counter and MAC
       have committed. Memory keeps the old ciphertext, and the tenant's next
       read fails as tampering although none of its writes failed.
     - medium, lost write
     - The sweep write keeps its slot until its last B and is written once
       more, with the same data, under the held line lock. A pass advances
       ``RETRY_COUNT``. A second error is logged as type 5 with cause write
       and contains nothing.
     - ``test-top-sweep-write-error``
   * - 31
     - One initiator streams full-line AES-128 XTS writes at one beat a
       cycle, so the tracker's step launch issues on the data lanes in every
       cycle. A counter-mode read from another initiator never finds a free
       lane cycle for its keystream and holds its tracker, line lock and
       reorder-buffer slot while the stream runs. A sweep of a counter page
       stops the same way, and with it the writes and commands that wait for
       it. A finished counter-mode line can also wait for ever for a slot in
       the completion timeline.
     - medium, starvation
     - A chosen keystream is held until it launches. After 4 cycles of
       waiting it turns away the step's lane launches and returning XTS
       read data, so it launches within 8 cycles of being chosen, and
       choices rotate among the keystreams that are due. A finished line that
       has waited 2 cycles holds off lane issues until a completion slot is
       free. Row 72 later gave completions that need no lane a turn of
       their own, and both kinds now complete within 38 cycles. Assertions
       ``ops_keystream_wait_bound`` and ``ops_completion_wait_bound`` check
       both bounds.
     - ``test-top-keystream-bound``
   * - 32
     - Counter-mode reads of six pages park on MAC-line fills into two sets
       of the 8 KiB cache that hold seven dirty MAC lines each, written by
       stores and never filled, and one clean way. Victim choice takes a clean
       way before a dirty one, so each fill replaces the fill before it
       while that fill's reads still wait to replay. The reads replay, miss
       and fetch again for ever, and the dirty lines are never written back.
     - high, livelock
     - A MAC line installed by a fill is marked unread until a CtrRead is
       served from it. A fill's victim choice takes an empty way, then a
       clean way, then a dirty way, which starts a write-back, and an
       unread line only when no other way qualifies. A store takes an
       unread line as a clean one: with the fill's order, a counter
       block's write-back waited for a MAC write-back slot and stopped
       the walks behind it (``test-tree-evict-parent`` hung). A walk
       that installs a counter block has the same shape in the tree
       bank, where it has not been seen, and the tree bank keeps its
       order (listed as a known issue).
     - ``test-top-writeback-buffer-full``
   * - 33
     - Two CtrReads of one MAC line reach the pipeline's last stage in
       consecutive cycles and miss the line's field. The second looked up
       the MSHRs a cycle before the first allocated its fill, so it
       allocates a second fill. The first fill completes, a store dirties the
       line, and the line is evicted and written back while the second read
       is still in flight. That read returns memory from before the
       write-back and installs stale MACs.
     - high, false integrity failure
     - A fill allocated in the last stage is forwarded to the MSHR lookup of
       the operation one stage behind, which then waits on that fill. The
       MSHR file asserts that a fill never names a line that an entry
       already holds (``mshr_fill_line_unique``).
     - ``test-tree-range25`` (failed with the victim order of row 32 in
       both banks before the forwarding)
   * - 34
     - Three pages under one level-1 node each have twenty reads parked on
       their walks. The set of the 1 KiB cache holds the three nodes of
       their path, pinned by children, and four dirty counter blocks, so
       one way is clean. Each walk's install takes the clean way, which
       holds the block that the walk before it installed for reads that
       have not replayed yet. Those reads miss, walk again and take the way
       back, and the dirty blocks are never chosen.
     - high, livelock
     - A line that a walk or fill brings in for parked operations is held,
       and never a victim, until every operation it woke has replayed. A
       walk holds its counter block, and a MAC-line fill holds the block of
       its read and the MAC line. The walk slot or MSHR is not reused
       meanwhile. An install that finds every way held, pinned or dirty
       without a write-back slot takes none and tries again. The MAC bank's
       unread order was removed. ``park_miss_bound`` checks that a parked
       operation waits for at most three walks and fills in a row.
     - ``test-tree-livelock`` (counter blocks fetched three and four times
       for one burst of reads before the fix) and
       ``test-top-mcache-livelock``
   * - 35
     - A first initialization drops a dirty level-1 node. Its level-2
       parent, no longer pinned, is evicted and written back before the new
       level-1 node is installed, and memory holds a level-2 counter for a
       level-1 image that was never written. A later fetch of that node
       fails its check.
     - medium, false integrity failure
     - The level-2 node above the group is not evicted while the first
       initialization's walk runs.
     - ``test-tree-random-evict`` (failed in the image check with the held
       lines of row 34 and without this fix)
   * - 36
     - Six MAC lines of one set fail every write. Each is written back, fails
       twice, is logged, and goes back into the cache dirty, so it is
       evicted, fails and is logged again. The two MAC write-back slots wait
       to put their lines back into a set whose other ways are such lines,
       and fills and stores of the set stop.
     - high, hang and log flood
     - A MAC line whose write-back fails twice is merged into the cache
       only when the cache holds the line again, and otherwise moves to the
       failed-write-back buffer with its failed fields, taking no way. A
       fill installs the line clean and leaves the entry, and the first
       store or block MAC that changes the line takes the fields back,
       dirty. A line that finds the buffer full is dropped, and its stale
       copy in memory fails the next check of its data lines. Each double
       failure gives one log entry. A write-back operation that the issue
       stage passed over for a walk goes ahead of the walks next time, and
       restores go ahead of the other write-back operations, so a walk fill
       that retries into the full set cannot hold back the restore that
       frees a MAC write-back slot for it.
     - ``test-tree-mac-write-fail`` (hung at the watchdog before the fix)
       and ``test-top-mac-writeback-twice`` (hung with both MAC write-back
       slots waiting to restore before the change of issue order, and wrote
       each line six times before the fill installed it clean)
   * - 37
     - An AES-256 XTS read stream returns data at one beat a cycle beside
       AES-256 writes, and an AES-128 XTS read's data returns from memory.
       Its lane step cannot issue exactly 4 cycles after an AES-256
       operation, because both results would meet in the same cycle, and
       an AES-256 operation issues in every cycle. The AES-128 step waits
       with its tracker, line lock and reorder-buffer slot held for as long
       as the stream runs.
     - medium, starvation
     - AES-128 lane steps take turns, round robin over the trackers with
       one due. A step that has held the turn for 4 cycles blocks AES-256
       lane issues, except a keystream that has waited its own limit, and
       launches within 12 cycles of taking the turn. The assertion
       ``ops_short_wait_bound`` checks it.
     - ``test-top-lanes-mixed-aes``, ``test-top-lane-turn`` and
       ``test-top-keystream-bound``
   * - 38
     - A read of a sibling page hits its counter block and misses its MAC
       line, so its fill holds the block. A ``PAGE_INIT_FIRST`` of the group
       must drop the block, finds it held and retries, and a stream of such
       reads keeps a hold on the block for as long as it runs.
     - medium, starvation
     - A read that no walk woke parks behind its group's first
       initialization instead of starting a fill that would hold the block.
       The drop of a held block waits and is retried, and never skips it.
     - ``test-tree-init-held`` (the initialization waited out the whole
       6,000-cycle read stream before the fix)
   * - 39
     - A read woken by its walk replays, finds its MAC line missing and all
       16 MSHRs busy, and parks again. The hold ends at that replay, another
       walk's install takes the block's way, and the read is walked again,
       for as long as the MSHRs stay busy.
     - medium, starvation
     - Such a read keeps its walk's hold until its next replay, and while it
       does, a walk is admitted only when one MSHR stays free. Its wait for
       an MSHR is bounded by the MSHR reservation of row 44, and when walks
       own all 16 MSHRs the hold ends as before.
     - ``test-tree-hold-mshr-wait`` (passes on the RTL before the fix too,
       because a second fetch of a block cannot be told from a restart at
       the unit's ports; a probe counted 124 replays that missed their
       walk's block before the fix and none after)
   * - 40
     - Four MAC lines of pages that are no longer read fail their
       write-backs twice and fill the failed-write-back buffer. A node's
       write-back then fails twice, finds the buffer full and is dropped,
       and every page under it fails until reset.
     - medium, loss of availability
     - MAC lines take at most two of the four entries, so two always remain
       for counter blocks and nodes.
     - ``test-tree-fwb-tree-room`` (fault 2 after a dropped node before the
       fix)
   * - 41
     - A store to a MAC line held in the failed-write-back buffer goes out
       as a masked write, and a later fill takes the older buffered field
       back over it, so the line fails its check.
     - none, the case does not arise
     - A store that misses is held in the store buffer and written through
       the pipeline, which takes the buffered fields and writes the stored
       field over them. No store is a masked memory write. The documents
       that described one were corrected.
     - ``test-tree-fwb-store``
   * - 42
     - Counter-mode lines waiting for a completion place and an AES-128
       step forced by its lane turn claim the same cycles, so one of the
       12-cycle turn bound and the 15-cycle completion bound fails.
     - none, the case does not arise
     - The completion place lies nine places after the AES-128 result place,
       only one completion gap travels at a time, and the completion hold
       wins a shared cycle, so the forced step loses at most one cycle. The
       unit contract now states this order.
     - ``test-top-lane-turn`` (reaches both bounds exactly; a copy with a
       gap for every waiting line fired ``ops_short_wait_bound``)
   * - 43
     - Every way of one MAC set is held for reads that wait to replay. A
       block MAC write and two walk fills retry into the set each time the
       MAC bank frees, and each takes the bank for four cycles. The replays
       need the MAC bank too and lose every free cycle to them on the issue
       stage's fixed priority, so the holds never end and the engine stops
       with memory idle.
     - high, hang
     - A replay that the issue stage passes over for an operation that takes
       the MAC bank (a MAC-line fill, a block MAC write or a buffered store)
       goes ahead of every source but the advances at its next chance.
     - ``test-top-block-mac-fill`` with its traffic on all 96 pages (hung
       before the fix, and still listed for the case of row 16)
   * - 44
     - A read woken by its walk finds all 16 MSHRs busy and parks, keeping
       the walk's hold. Each time an MSHR frees, the fill of another read
       that replays or arrives first takes it, so the read waits for as long
       as other reads keep missing on MAC lines, and its hold keeps a way of
       the block's set for all that time.
     - medium, starvation
     - Reads that find no MSHR take turns at one MSHR reservation. While it
       is held, other fills and walks leave one MSHR free, and the owner is
       woken when one is free and takes it at its replay.
     - ``test-tree-mshr-turn`` (passes on the RTL before the fix too,
       because the ports do not show which read took a freed MSHR; the
       assertions ``park_reserve_kept`` and ``park_mshr_turn_bound`` check
       the rule)
   * - 45
     - A replay waits at the issue stage of a set whose ways are all held.
       Walk installs that retry into the full tree set and MAC-line fills
       that retry into the full MAC set alternate, each taking its bank's
       tags for 4 cycles, so the replay, which needs both tags free in one
       cycle, is never eligible when an operation that takes the MAC bank
       issues and never gets its turn. The holds that would free the set
       end only at such replays.
     - high, hang
     - A replay that waits while any operation takes a bank's tags gets the
       turn, and while it holds the turn only advances and the replay are
       issued, so it issues within 116 cycles: 4 cycles of tag busy and two
       for each advance of at most 7 open chains of 8 (the first figure, 192
       cycles, did not count the chains that operations already in the
       pipeline start).
     - ``test-tree-replay-turn`` (passes on the RTL before the fix too; its
       longest operation took 1,932 cycles before and 956 after) and the
       assertions ``issue_replay_turn_bound`` and ``issue_advance_chains``
   * - 46
     - Two MAC lines of pages that are no longer written fail their
       write-backs twice and take both MAC-line entries of the
       failed-write-back buffer for good. Every later MAC line whose
       write-back fails twice is dropped, and the data lines under it fail
       their next check even after memory has recovered.
     - medium, false errors and containment
     - A buffered MAC line is written back again from the buffer whenever
       both MAC-line write-back slots are idle, and leaves the buffer on
       OKAY. A retry waits for fills of its line, is not logged, and after
       two failures pauses all retries for 1,023 cycles.
     - ``test-tree-fwb-retry`` (both lines still differed in memory before
       the fix). ``test-top-mac-writeback-twice`` checks the two failed
       writes and the one log entry of each such line, the pause after a
       failed retry and each line's exit from the buffer on its first OKAY
       write
   * - 47
     - Four walks run and more operations miss their counter blocks. Each
       finds no free walk slot and parks until any walk, fill or write-back
       ends. When a slot frees, whichever of them replays first takes it, so
       one operation can lose every freed slot to newer ones, and the same
       holds for overflows that wait for one of the two sweep contexts.
     - medium, starvation
     - Operations that find no walk slot, and overflows that find no
       context, take turns at a walk-slot turn and a context turn, granted
       round robin over the park entries. While a turn is held, others take
       the resource only while two are free, and the owner is woken when
       one is.
     - ``test-tree-walk-turn``, ``test-tree-context-turn`` (both pass on the
       RTL before the fix too; the turns are checked by
       ``owner_grant_bound``, the park proof and ``formal-tree-owner-turn``)
   * - 48
     - A counter-mode write stream over more than the MAC bank's lines
       evicts a dirty MAC line every few writes, and each write-back holds a
       MAC-line write-back slot for at least the memory latency. One slot is
       then always busy or being entered, and a buffered MAC line, which was
       retried only while both slots were idle, is never retried. Two such
       lines keep both MAC-line entries of the failed-write-back buffer, and
       the next MAC line that fails twice is dropped, so its data lines fail
       their next check.
     - medium, false errors and containment
     - A retry takes any free MAC-line write-back slot, ahead of an eviction
       in the same cycle, while no other retry holds a slot. The other slot
       always ends at a memory answer, so evictions still get one.
     - ``test-tree-fwb-retry-busy`` (the recovering line was never written
       back from the buffer during 20,000 cycles of counter writes before the
       fix) and the assertion ``wb_retry_one_slot``
   * - 49
     - Both MAC-line entries of the failed-write-back buffer are taken. The
       lower entry's line fails every write and the other line's failure was
       transient. The lowest buffered line was always retried first, so after
       every pause the failing line was chosen again and the other never
       left the buffer.
     - medium, false errors and containment
     - Buffered MAC lines are retried in round robin by entry, starting after
       the entry retried last.
     - ``test-tree-fwb-retry-busy`` (same run as row 48) and the assertion
       ``fwb_retry_round_robin``
   * - 50
     - Both sweep contexts are busy and an overflow is granted the context
       turn. While it waits, other traffic evicts its counter block. When a
       context frees, its replay misses the block and starts a walk, which
       ended the turn, so the next owner took the context, and the overflow
       asked again behind up to 63 others, on every round. A read that owns
       the MSHR reservation lost it the same way.
     - medium, starvation
     - The ask for the MSHR reservation is kept until the read finishes or
       waits on a fill of its MAC line, and the ask for the context turn
       until the overflow finishes. The owner keeps its turn through the
       walk, which holds the block for the replay after it.
     - ``test-tree-owner-evict-mshr`` and ``test-tree-owner-evict-context``
       evict the owner's block during its wait (by a read, because a counter
       write anywhere wakes every parked overflow), and ``test-tree-turn-order``
       checks the round robin of the walk-slot turn. Each failed on a copy of
       the RTL with the kept ask or the kept turn taken out. The park proof
       (``formal-tree-park-hold``, at 4 entries) checks under the new asks
       that the reservation stays with its owner until the owner finishes or
       waits on a fill and that an asking entry sees at most 3 grants to
       others, and the assertions
       ``park_reserve_kept_over_walk`` and ``park_ctx_turn_kept_over_walk``
       check the kept turns in every tree and top-level test
   * - 51
     - Found by reading the design. An AES-128 XTS commit gives up its lane
       turn in every cycle in which the commit queue is full, and takes a new
       turn, round robin, only when the queue has room. While AES-256 and
       other commits take each place that frees, its wait has no bound.
     - medium, unbounded wait
     - An AES-128 commit keeps its turn while the queue is full, and those
       cycles are not counted towards ``ShortWaitMax``. Meanwhile the turn
       turns nothing away. Once the turn is at its limit, other commits
       launch only while the queue has two places free.
     - ``test-top-commit-turn-full`` (passed before the fix as well, because
       no check at the ports tells the lost turn apart; the bound is checked
       by ``ops_short_wait_bound``, ``ops_commit_turn_reserved`` and
       ``ops_commit_turn_room``)
   * - 52
     - Found by reviewing the unit contracts after the fix above. The write
       channels of ``m_axi`` are held back, the commit queue is full, and an
       AES-128 XTS commit holds the lane turn. An AES-128 XTS read returns
       while AES-256 XTS read data returns in every cycle. Its lane issue
       meets the AES-256 issue of 4 cycles before in every cycle, and it
       cannot take the turn, so it waits for as long as memory holds writes
       back.
     - medium, unbounded wait
     - A commit holds the turn only while the queue has room. On a full
       queue it keeps a queue claim, and the turn passes to the next AES-128
       step that is due, commits excluded. The claim takes the turn back,
       ahead of the round robin, once the turn is free and the queue has
       room. A claim at ``ShortWaitLimit`` keeps the last queue place.
     - ``test-top-commit-turn-full`` (its AES-256 read stream phase failed
       before the fix, with a first beat 175 cycles over memory latency
       against a bound of 26; the bounds are checked by
       ``ops_short_wait_bound``, ``ops_commit_wait_bound`` and
       ``ops_claim_wait_bound``)
   * - 53
     - Found by reading the design. A walk installs a fetched line whose
       victim is a dirty leaf while all 4 tree-line write-back slots are busy.
       Each slot that frees at a memory answer is taken by another install or
       eviction that reaches the execute stage first, and the walk's retry 8
       cycles later again finds none, so the wait has no bound. A MAC-line
       allocation with a dirty victim can lose every freed MAC-line slot in
       the same way.
     - medium, unbounded wait
     - A write-back slot turn, granted in round robin over the walk slots to
       a walk whose install found no slot. While it is held, others take a
       tree-line slot only while two are free, and the turn ends at the
       owner's next install that needs no slot or when its walk ends. The
       MAC-line wait is not fixed, because with 2 slots the same turn leaves
       others a slot only while both are free.
     - ``owner_grant_bound`` and ``owner_asked`` in the write-back slot turn
       (``ang_tree_owner``, ``formal-tree-owner-wb``) and
       ``exec_wb_owner_unheld`` in ``ang_tree_exec``, asserted in every
       tree unit test (``make tree-tests``). The MAC-line wait is row 55
   * - 54
     - Found by reading the design after a trial change hung a walk in a
       full set. At a 64 GiB range pages can have all eight lines of their
       paths in one tree-bank set, and at 1 KiB every path is in the one set.
       A walk holds the install token and installs its path into such a set
       while a first initialization of a page under one of its level-3
       nodes starts. That walk holds its level-2 node against eviction from
       its start and waits for the token. Once the installing walk has
       evicted the lines below it, that level-2 node is the only way left
       that is not pinned, so each walk waits for the other.
     - high, deadlock
     - A first initialization takes the install token before its first drop,
       only while no other walk holds MSHRs and no line of its group is in
       flight, and keeps it until it ends. Its holds start only then. No
       walk outside its group is admitted from its first drop request, and
       none while it holds the token. The token holder's own lines in a set
       are at most 8, and every other line leaves without an install
       (ang_tree, Tree lines). A walk that starts over during its installs
       now also gives back the count that its last installed line holds for
       the next level, which it kept before. ``test-tree-restart-install``
       reaches that restart and checks every children count once the unit
       is idle (it passes on the earlier RTL too).
     - ``test-tree-deep-set`` (4 KiB) and ``test-tree-deep-set-small``
       (1 KiB), both hung before the fix, and ``walk_init_token_alone`` and
       ``walk_init_token_kept`` in ``ang_tree_walk``
   * - 55
     - Found by reading the design. Reads keep MAC-line fills coming while
       writes keep every MAC line of a set dirty and memory answers
       metadata writes late, so both MAC-line write-back slots are nearly
       always taken. A walk's MAC-line fill retries 8 cycles after each
       failed try, while the fill unit and the block MAC writes retry as
       soon as their results return, so the walk can lose every freed slot,
       and the reads parked on its walk wait with it.
     - medium, unbounded wait
     - A MAC-line slot claim, asked for by an allocator that has needed a
       slot for 256 cycles and granted in round robin over the 10 allocators
       (walk slots, fill unit, tree-line slots, store buffer). While it is
       held, others take a MAC-line slot only while two are free, and it
       ends at the owner's next try that needs no slot or when the owner
       leaves. The store buffer, while it owns the claim and a slot is free,
       issues ahead of the walks and write-backs. The wait of 256 cycles
       keeps the claim out of normal traffic, where the turn of row 53
       applied to 2 slots held back fills.
     - ``owner_grant_bound``, ``owner_asked`` and ``owner_waited`` in the
       MAC-line slot claim (``ang_tree_owner``, ``formal-tree-owner-claim``) and
       ``exec_mac_owner_unheld`` and ``exec_mac_others_two`` in
       ``ang_tree_exec``, asserted in every tree unit test (``make
       tree-tests``). ``test-tree-mac-claim`` checks at most 22 slots freed
       after an allocator's first 260 cycles of need. It passes before the
       fix as well: the longest wait was 1,637 cycles with 11 slots freed
       before the fix and 502 cycles with 2 after it, so the test does not
       show an unbounded wait. ``test-tree-mac-claim-heavy`` runs the case
       longer (18 slots freed before the fix, 2 after it). It found the fault
       of row 56, a MAC-line write-back while a fill of the same line is in
       flight, which failed it before and after this fix.
   * - 56
     - Found by ``test-tree-mac-claim-heavy``. A walk's level-0 probe finds
       the page's first MAC line cached and dirty but without its block
       field, so the walk takes an MSHR for the line and reads it. Before
       the read returns, a MAC-line allocation in the same set evicts the
       line, because it is not marked as filling, and its write-back goes
       to memory beside the read. The walk's fill then finds the line gone
       and installs the fetched image clean, which may hold fields older
       than the write-back. A walk admitted in the cycle of the eviction
       can also send its read while the write is in flight.
     - medium, a stale MAC installed clean. By reading, its data line
       fails one check and passes the retried fetch, because memory holds
       the newer fields
     - From a walk's admission until its fill installs the line, the
       cached line is no victim: the stage-1 victim choice passes over it
       and stage 3 refuses it when stage 2 finds the walk's MSHR. A walk is
       not admitted while an allocation in stage 2 or 3 has its MAC line as
       the victim (ang_mcache, MAC lines).
     - ``exec_mac_victim_unfetched`` in ``ang_tree_exec`` and
       ``wb_mac_write_unfetched`` in ``ang_tree_wb``, asserted in every tree
       unit test (``make tree-tests``). ``test-tree-mac-claim-heavy`` itself
       passed on the RTL just before the fix, where other changes had moved
       its timing, but seeds 2 to 8 of it failed there and pass after it.
       ``test-tree-mac-claim-heavy-seed7`` keeps seed 7, which failed at
       cycle 57,852 (MAC line 1952) with ``wb_mac_write_unfetched`` firing
       in the same cycle, and after the fix sees 7,892 allocations beside a
       dirty line that a walk fetches and one refused victim.
   * - 57
     - Found in code review of the RTL. Row 11's fix addressed the key RAM
       from the ``m_axi`` RID pins in the port cycle, so a path ran from the
       memory port's pins through ``ang_mem``'s fall-through queue and the
       tracker's tag steering into ``ang_aes``'s key RAM and lane start. It
       was the worst path of the synthesized top before wires and the
       tracker's layout miss (-148 ps at ``lane_issue_valid_o``), and the unit
       budgets along it added up to more than one period.
     - high, timing
     - Every ``m_axi`` R beat and B response is registered in ``ang_mem``
       before any routing, ID release or lookup. The tracker's lookup and the
       key RAM read take the next cycle, and the whitening joins the first
       round stage (data lanes 10 / 14 cycles, pad lane 11 / 15), so the XTS
       first beat stays at 14 / 18 over memory latency. A counter-mode read
       with hits takes 8.
     - ``test-top-perf`` (also ``-minimal``, ``-aes256-notree``),
       ``test-top-counter-perf``, ``test-top-read-burst-mix``; ``make synth``
       and ``make boundary-pins`` (no ``m_axi`` R pin reaches another unit)
   * - 58
     - Row 57's first stage as first built chains two key steps after the
       key RAM's clock-to-output: round key 1 from round key 0, then round
       key 2 for the stage register. Synthesis probes put that stage 98 to
       161 ps behind a plain round stage, which had 78 ps of slack after
       layout.
     - high, timing
     - Every start key is stored as the first two round keys of its
       direction, computed at key load (round key 1 of an AES-128 key, the
       two last round keys for decryption), and the integrity key register
       holds its round key 1 likewise. The first stage takes round key 1
       from the word and computes only the key of round 2 beside round 1, as
       every other stage does. The key words are 512 bits (data RAM) and 256
       bits (tweak RAM) in both builds.
     - ``test-aes-seed1``, ``test-aes128-seed1``, ``test-aes-random-state``,
       ``test-top-perf`` (also ``-minimal``, ``-aes256-notree``),
       ``test-top-key-retire``; ``make synth``
   * - 59
     - Row 57 left the unit constraints as they were, 30 % of the period on
       each side of every unit port, so the tracker's lookup path kept the
       same budget and two units that meet on a wire could each spend 70 %.
     - high, timing sign-off
     - Every unit port gets half the period on each side, the ports of the
       block keep 30 %, and each path that needs more has a split among the
       units it crosses, listed in ``doc/layout.rst`` and given by the
       constraints (Unit boundaries).
     - ``make boundary`` (every split met on each side, Unit boundaries of
       ``doc/layout.rst``)
   * - 60
     - The lane and pad latencies were written as literals outside the
       tracker (the tree's pad due count, an assertion's delay, the unit
       testbenches). With the shorter lanes, a tree pad would return a cycle
       before its due bit and be taken as a tracker's tweak: wrong XTS data
       and a tree job that never ends.
     - high, data corruption and hang if missed
     - Every such count is taken from the package's lane and pad latency
       functions.
     - ``test-aes-seed1``, ``test-tree-smoke``, ``test-top-xts-random``,
       ``test-top-counter-random``
   * - 61
     - With the port register, a rule of room for two entries in every
       response queue would drop ``m_axi`` R ready for two cycles after two
       bypass beats, where it stayed high before.
     - low, throughput
     - A queue counts as ready when it has room for two entries, or for one
       when the registered beat does not go to it, which keeps the margin of
       before and still reads no input.
     - ``test-top-read-burst-mix``, ``test-top-bypass-random``
   * - 62
     - The tracker loaded its lanes-up flag from ``ang_aes``'s issue ready,
       which depends on the key size of the key ID that the lookup selects,
       so a path ran from the tracker through ``ang_aes`` back into the
       tracker in the lookup cycle.
     - low, timing
     - The tracker takes its lanes-up flag from ``keys_ready``, a register
       of ``ang_aes`` that the end of the key sweep sets, and no longer reads
       the lane ready for a decision. Its assertion that every issue is
       taken stays.
     - ``test-top-first-cycle``, ``test-top-reset``, ``test-top-random-state``
       (also ``-minimal``)
   * - 63
     - The port register reset only its valid bits, though its ID, response
       and last bits select tracker state and queues.
     - low, control state from unknown values
     - The ID, response and last bits of both port registers are reset with
       their valid bits. The data bits are not.
     - ``make gls`` (reset from unknown state)
   * - 64
     - Found while checking that no pin of the block reaches another unit in
       one cycle. ``s_axi_rready_i`` reached ``ang_mem``'s bypass response
       queue through the front's R merge, and the APB inputs reached
       ``ang_err``'s log pointers through the log pop.
     - medium, timing
     - The front's R output has two slots, and a source is taken while the
       second is empty, so the ready toward ``ang_mem`` reads no pin and no
       cycle is added. ERR_POP is decoded in the APB setup phase into a
       register that pops the log in the access phase, in the same cycle as
       before.
     - ``test-top-perf``, ``test-top-bypass-random``,
       ``test-top-bypass-interleave``, ``test-top-hot-read``,
       ``test-top-error-log``, ``test-top-register-rules``; ``make
       boundary-pins``
   * - 65
     - Found by reading the open wait of row 56. A walk fetches its page's
       first MAC line, cached dirty without the block field, and the line
       stayed out of victim choice until the walk's fill, after all its
       installs, which wait for the install token and for tree ways. An
       allocation in a set whose other ways were held or filling was refused
       for all that time.
     - medium, wait without a bound
     - The line is kept from being a victim only until memory answers the
       read. A write of the line that starts after the answer marks the
       fetch as overtaken, and the walk's fill then installs none of its
       fields and only clears the fill mark.
     - ``test-tree-mac-pin`` (failed before, a line kept 505 cycles after
       the answer); assertions ``walk_slot_mac_pin_unanswered`` and
       ``exec_mac_stale_untaken``
   * - 66
     - Found by reading the open wait of row 54. The install token holder
       finds every way of its set held or pinned, and reads that hit cached
       blocks and miss their MAC lines keep starting fills that hold those
       blocks, so no way frees while the reads go on. A held block in
       another set can also keep a node of the waiting set pinned.
     - medium, wait without a bound
     - From the holder's first refused install until one of its installs is
       taken, no hold starts anywhere in the cache, except a read's kept
       walk hold moving to its fill and the MSHR reservation owner's fill.
       The install then waits only for the holds it found, each of which
       ends at replays or when memory answers a fill.
     - ``test-tree-install-hold`` (failed before, a 7,641-cycle wait, 82
       after); assertions ``hold_install_wait_fill``,
       ``hold_install_wait_walk`` and ``walk_install_wait_token``
   * - 67
     - Found by ``test-tree-random-evict`` after row 66 moved its timing. A
       first initialization that holds the install token waits in admission
       after its drops. A first initialization of another group starts its
       drops meanwhile, which holds back every walk outside its group, the
       token holder included, and then waits for the token.
     - high, deadlock
     - The token holder is admitted whatever other first initialization
       waits to drop.
     - ``test-tree-init-pair`` (hung before), ``test-tree-random-evict``;
       assertion ``walk_init_token_unblocked``
   * - 68
     - Found by reading the install token rule of row 54. The token went to
       the lowest-numbered walk slot that waited for it in its pin phase.
       Walks in lower slots that kept finishing their fetches took it each
       time it freed, so a walk in a higher slot could wait for as long as
       they went on, and the reads parked on it with it.
     - medium, wait without a bound
     - The token passes in round robin over the walk slots, after the slot
       that held it last, among the walks waiting in their pin phase and the
       restarted walks that can be admitted in that cycle. A restarted walk
       that is passed over is not admitted in that cycle. A waiting walk sees
       at most 3 others take the token before it.
     - ``test-tree-token-turn`` (failed before, one walk passed over 7
       times, at most 2 after); assertions ``walk_token_turn_bound`` and
       ``walk_token_turn_order`` in ``ang_tree_walk``, asserted in every tree
       unit test and in the walk admission testbench of the formal proofs;
       ``formal-tree-walk-admit`` proves the bound at 2 walk slots
   * - 69
     - Found by reading the rule of row 66. The token holder's fill of its
       MAC line, after its installs, finds every way of its MAC set held,
       while reads keep starting MAC-line fills in that set, each of which
       holds its line from its install until its reads replay. The rule of
       row 66 stops new holds only while an install into the tree bank
       waits.
     - medium, wait without a bound
     - Open. A trial that extended the rule of row 66 to a refused MAC-line
       fill of the holder made ``test-tree-write-errors`` fail with fault 2
       on honest memory (page 7, after its counter block failed its
       write-back twice). The cause was not traced and may be the fault of
       row 71, so the trial was not kept.
     - ``test-tree-mac-fill-hold`` was written for the case but does not
       reach it (the holder's fill was never refused in its traffic), so it
       fails its own check and is listed as a known failure
   * - 70
     - Found by ``make boundary-ang_tree``. A request's fields reached the
       other port's ready through the round robin of the issue stage
       (``mac_store_i`` to ``ctr_req_ready_o``, -309 ps, and ``ctr_req_i`` to
       ``mac_store_ready_o``, -291 ps), each port's own fields reached its
       ready through the checks of the issue stage, and ``cfg_i`` reached
       ``sweep_page_o`` through the range base (-86 ps). No split was listed
       for any of these paths.
     - medium, timing
     - ``ctr_req`` and ``mac_store`` each take a request into a one-entry
       holding register whenever it is empty, and a request that cannot issue
       in the cycle of its handshake issues from there, so both readies come
       from registers. A ``ctr_req`` does not issue while a ``mac_store``
       waits in its register. The range base is registered with the rest of
       the layout.
     - ``make boundary-ang_tree`` (no miss after the fix); every tree unit
       test and the top-level counter, sweep and tree tests; assertion
       ``issue_new_after_store`` in ``ang_tree_pipe_issue``
   * - 71
     - Found by ``test-tree-restart-install-long``, the traffic of
       ``test-tree-restart-install`` run for 16 rounds instead of 6. A walk
       takes the counter of its topmost line from the cached parent at its
       probe. Before it is admitted, another walk can install that line,
       which can then turn dirty, advancing the counter, leave the cache and
       be written back under the new counter. The first walk then fetches
       the new line and checks it under the old counter. In the traced run
       walk 3 probed the level-1 node of page 0x68868f at cycle 201,117, walk
       2 installed that node at 201,205, it was evicted at 201,282 and
       written at 201,390, and walk 3, admitted at 201,423, failed its check
       at 201,492. The same race before its retry failed the retry, and the
       read got fault 2 on honest memory.
     - high, a false integrity fault
     - A walk is marked overtaken when another walk installs a line of its
       path at or above its first level. A failed check of an overtaken walk
       starts the walk over, with a new probe, like a check of a stale walk,
       and does not count toward the fault.
     - ``test-tree-restart-install-long`` (failed before with seed 1 at
       cycle 202,050 on the RTL with the token turn, and with seed 4 on the
       RTL before it)
   * - 72
     - One initiator reads six lines of an XTS page at one line a cycle, so
       read data is issued into the data lanes every cycle and fills every
       slot of the tracker's completion timeline. An operation whose result
       needs no lane (a walk's table line in the minimal build, a
       ``TABLE_READ``, the counter step of a page initialization, a failed
       line returning its error) launches only into an empty slot 1 and
       waits as long as the stream lasts (seen for 20,000 cycles).
     - high, starvation
     - Steps that need no lane take a round-robin turn of their own. Once the
       turn or the oldest counter-mode line has waited 2 cycles, the
       completion hold turns lane issues away and makes a gap, which goes to
       the two kinds in turn. Both enter the timeline within 38 cycles
       (``CompletionWaitMax``). No new hold starts for 10 cycles after a
       plain gap, so the AES-128 lane turn keeps its bound of row 52.
     - ``test-top-plain-stream-walk-minimal``, ``test-top-plain-stream-init``;
       assertions ``ops_completion_wait_bound``, ``ops_plain_wait_bound``,
       ``ops_plain_turn_launch`` and ``lanes_plain_turn_slot``
   * - 73
     - Counter-mode writes of pages A and B overflow and take both sweep
       contexts, and a third overflowing write (ID 0x23) waits for a
       context. Writes of IDs 0x30 to 0x3B to other pages get their counters
       and reach memory at once, but their B responses wait 8,300 to 12,300
       cycles, because protected B responses leave from one list in AW order
       over every ID.
     - high, progress of unrelated IDs
     - The B list links the bursts of each ID in AW order and picks finished
       bursts with no older burst of their ID waiting, round robin from
       registered state. A waiting write holds back only later writes of its
       own ID.
     - ``test-top-b-order-sweep``, ``test-top-b-order-held`` (also
       ``-minimal``); assertions ``border_id_order`` and
       ``border_pick_wait_bounded``
   * - 74
     - One-line reads of line k of 64 XTS pages in turn run at 0.084 beats
       per cycle, one-line writes at a 4 KiB stride at 0.056, and 64 reads of
       line 0 of 64 pages reach 5 in flight. The line-lock set is taken from
       line-address bits 4:0 alone, so lines 2 KiB or 4 KiB apart share one
       set, user operations get five of its ways, and one operation that
       finds its set full waits in the user holding register in front of all
       later user operations.
     - high, throughput and in-flight targets missed
     - Closed by the fully associative lock table of row 81, in which the
       address of a line does not choose its entry. Sweep lines wait in a
       holding register of their own. The counter port takes the oldest
       request in claim order, at most 24 user operations are in the tree,
       and while more than 8 wait for their counter and no sweep line is
       offered the intake holds new user reads, and new user writes while a
       read waits. This bounds the waits behind the tree that the spread
       lets in. Writes are not held while no read waits, because a held
       write keeps its W beats, and the bypass AWs queued behind them in the
       front, from moving. Strided reads and writes run at 0.998 to 1.000
       beats per cycle, and 64 reads of line 0 of 64 pages reach 64 in
       flight.
     - ``test-top-lock-stride`` (also ``-minimal``), ``test-top-mac-wb-pressure``,
       ``test-top-mac-wb-fail-pressure``, ``test-top-stride-pressure`` (also
       ``-minimal``), ``test-top-stride-fail-pressure``,
       ``test-top-stride-sweeps``; assertions
       ``ops_ctr_pick_in_claim_order``, ``ops_ctr_pass_max``,
       ``ops_ctr_ops_max``, ``tracker_crowded_holds_reads`` and
       ``tracker_crowded_holds_writes_behind_reads``;
       ``test-top-mdcap-share`` for bypass AWs behind protected writes;
       ``test-top-sweep-traffic`` for accesses during a sweep;
       ``test-top-lock-order`` (also ``-minimal``) and
       ``test-top-lock-order-counter`` for the order of one line and one ID
   * - 75
     - With ``MDCAP.SHARE`` 1 or 2, sweeps of overflowed pages, metadata
       traffic and bypass reads, and an AR port ready one cycle in four, the
       re-encryption class is granted only when the metadata class happens
       not to request. The capped classes shared the round-robin pointer of
       the bypass and data classes, which always left the metadata class
       ahead when the cap opened, and ``arb_meta_wait_bounded`` fired.
     - high, starvation of sweeps
     - Each address-channel arbiter takes turns over three slots (bypass,
       data, and one for both capped classes). Inside their slot the capped
       classes alternate on every capped grant, whatever is granted between
       them. The wait bound is 33 grants to other classes.
     - ``formal-mem-arb`` and its cover, ``formal-sim-mem-arb``,
       ``test-top-capped-turns``, ``test-top-mdcap-share``
   * - 76
     - 250 random write bursts to 70 XTS pages over 68 page-table lines, so
       that many writes walk, with memory answering each B 7 to 9 cycles
       after the last W. The tracker took no data write response while its
       result slot held an internal read or its error queue was full, the
       class-1 B queue of the memory port filled, ``m_axi_bready_o`` fell and
       ``engine_b_room`` fired.
     - high, a port rule broken
     - The tracker takes every B in the cycle it is offered. A line that
       cannot finish on its last B keeps its lock and record, and waiting
       lines finish from their records round robin, one a cycle.
     - ``test-top-write-walks-b-ready`` (also ``-minimal``); assertion
       ``crypto_wr_rsp_taken``
   * - 77
     - Minimal build: the data write of a write-once line gets SLVERR and its
       MAC-line write OKAY. The MAC line carries the written flag set at
       commit, so a second full-line write is refused with type 9 and the
       line then fails its check.
     - medium, a line lost after one memory error
     - After either B is an error, the line sends one more MAC-line write
       with only its flag byte strobed and cleared, and finishes on its B.
     - ``test-top-write-once-failed-data-minimal``
   * - 78
     - Minimal build: a write with no strobe set, or a narrow write whose
       strobes all lie outside its active lanes, to a written write-once
       line is answered SLVERR and logged as type 9. The written flag was
       judged at the policy response, before the beats had arrived.
     - low, a false error
     - The refusal is judged on the tracker's next state once the policy,
       the MAC line and every beat are in, and only if a strobe is set.
     - ``test-top-write-once-no-strobe-minimal`` (and the default build)
   * - 79
     - Minimal build: ``PAGE_INIT_NEXT`` of a page whose page-table page is
       not initialized logs 64 type-13 entries, 16 in the log and 48 in
       ``ERR_OVERFLOW``, because each of the 64 line writes walks the page
       entry and fails on its own.
     - low, the log flooded
     - The command's first line goes alone as its first step in both builds,
       and a refusal or failed walk there ends the command with one entry at
       the page's first line.
     - ``test-top-page-init-walk-fail-minimal`` (and the default build);
       assertion ``init_first_line_once``
   * - 80
     - The constraints made every path from ``rst_ni`` false, so neither
       recovery and removal at the reset pins nor the paths where the reset
       gates a port ready were timed. A release that reaches a ready in time
       but misses recovery at the register behind it would acknowledge and
       lose a handshake in the first cycle after reset.
     - high, a sign-off check missing
     - Only the assertion (the falling edge) is false. The release keeps the
       port delays of a block pin, recovery and removal are timed at both
       corners, and synthesis, the boundary check and the layout report fail
       on a miss or on an untimed reset pin.
     - ``make synth``, ``make boundary`` and ``make pnr`` of every unit
       (``doc/layout.rst``, Reset release, Layouts of every unit but the
       tracker and Layout of ang_tracker)
   * - 81
     - Lines drawn at random put more than five user operations into one of
       the 32 lock sets. 512 one-line XTS writes to random lines of 32 warm
       pages run at 0.81 to 0.91 beats per cycle and reads at 0.92 to 0.96,
       64 reads and 32 writes of random lines held by memory reach only 55
       to 63 reads at ``m_axi``, and 96 lines crafted to share one set reach
       5 writes and no read, streams of such lines 0.054 and 0.080 beats per
       cycle. A read keeps its way while memory holds its line and a
       committed write until its B, so a stream of one line a cycle holds
       about 70 to 90 entries, and an operation whose set is full waits for
       a memory round trip in front of later ones.
     - high, throughput and in-flight targets missed
     - The lock table is fully associative: 256 entries that each hold a
       full line index, in pools by index (184 user, 8 walk, 32 sweep, 32
       command), so the 8-bit entry stays the committed write's memory write
       tag. An entering operation is compared with the youngest holder of
       every line. A user read joins an open read entry of its line, and
       every other operation takes a free entry of its pool and becomes the
       successor of the youngest holder, which grants it when it is freed.
       User writes hold at most 120 entries, so every user read finds one.
     - ``test-top-random-line-writes``, ``test-top-random-line-reads``,
       ``test-top-one-set-in-flight``, ``test-top-one-set-stream``,
       ``test-top-full-in-flight`` (each also ``-minimal``);
       ``formal-tracker-lock``; pipeline model (``make model``); assertions
       ``lock_one_match``, ``lock_one_youngest``,
       ``lock_write_cap_leaves_room`` and ``tracker_user_read_finds_lock``
   * - 82
     - A read of line L that its policy refuses enters the table behind a
       write W1 of L that memory still holds. The refusal finishes the read
       at once and frees its entry, which grants its successor, a write W2
       of L, while W1 still holds the line. W2 merges into the line before
       W1's data is in memory, and W1's bytes are lost. If the freed entry
       is taken again for another line, the successor pointer that W1 still
       keeps grants an operation of that line out of turn.
     - high, data corruption
     - A tracker releases its entry only after it was granted. A failed or
       refused line, and a write with no strobes, leave only once they hold
       their lock.
     - ``test-top-failed-write-in-order``, ``test-top-refused-read-in-order``,
       ``test-top-failed-write-reuse``, ``test-top-refused-read-reuse``
       (each also ``-minimal``), which fail on a copy with the wait taken
       out of the failure steps; assertion ``lock_release_granted``;
       pipeline model, which finds the case with early release allowed
   * - 83
     - A line read sent before its operation enters the table is never
       marked as sent while waiting, so a write W2 of a line, held on a full
       pool while the older write W1 of the line finishes, merges into the
       old data that its early read returned.
     - high, data corruption
     - Did not hold against the design: an operation's first line read
       leaves in the cycle it enters the table, with the table's answer, and
       a read sent while the operation waits is dropped and sent again after
       the grant (``discard``, ``ml_stale``).
     - pipeline model (a read sent while waiting is dropped);
       ``test-top-read-after-write`` and ``test-top-lock-order`` (also
       ``-minimal``)
   * - 84
     - With a memory latency past about 130 cycles, a full-rate XTS write
       stream holds all 120 user-write entries. The next write waits in the
       one user holding register, and reads of other initiators behind it
       wait a B latency although their entries are free.
     - medium, throughput under long memory latency
     - None. No target is set at that latency, and with the 60-cycle memory
       model a write stream holds about 90 entries. A holding register for
       reads of its own would let them pass (known issues).
     - ``test-top-write-cap`` (also ``-minimal``) reaches the cap and
       measures the reads held behind it
   * - 85
     - The metadata protocol rules and the pipeline model described lock
       sets and reserved ways, so the chained table was not model-checked.
     - medium, a check missing
     - The pipeline model holds the chained table (youngest holder,
       successor, shared read entries, grants seen a cycle late, pools per
       client) and rules 13 and 14 of the metadata protocol describe it.
     - pipeline model (``make model``)
