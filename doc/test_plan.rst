============================
Dibbler-LLC Slice Test Plan
============================

1. Approach
===========

The slice is checked at its ports against a transaction-level reference model
(``dv/model/dbl_ref_pkg.sv``) written from the interface specification. The
model implements the index function, the generator, the install location and
the victim draw, so serialized tests predict every hit, miss, memory read,
write-back and response. Concurrent tests check data, domain isolation,
per-address response order and the memory image at the end. The testbench
models memory (latency, backpressure, reordering, interleaving and error
responses) and loads the keys over APB after every reset. Every test has a
cycle watchdog and starts from a random register state.

Units with the densest control logic also have their own testbenches in
``dv/unit/``: admission, registers, tag stage, install engine, trackers, data
store, permutation and FIFO. Three protocol models (``doc/models.rst``) and the
proofs of ``doc/formal.rst`` cover the ordering and pointer invariants.

2. Top-Level Tests
==================

The table below lists the top-level tests. ``dv/tests/tests.list`` gives the
seeds and builds that ``make test`` runs. The stream tests also print the
life of miss entries and trackers and the use of the tag pipeline from the
tracker monitor (``dv/tb/dbl_trk_mon.sv``).

=========================  =================================================  ==========
Test                       Checks                                             Spec
=========================  =================================================  ==========
smoke                      Read miss then hit, counters                       3.3
registers                  Reset values, access types, PSLVERR cases          7
perm_vectors               Model index function against the vector file       5.1
rw_basic                   Full and partial writes, hits and misses           3.4
evict_clean, evict_dirty   Serialized evictions, write-back addresses, data   5.4
merge                      Reads merged behind a miss                         4.1
clean_inv                  Clean-Invalidate hit clean, hit dirty, miss        3.5
stash                      Stash as full-line and partial install             3.4
mem_read_err               Read error answers the request and its waiters     9
mem_write_err              Write-back error answers every waiting request     9
malformed                  Beat count errors, REQ_ERR, interrupt              3.1
two_domains_same_addr      Per-address order across domains                   4.1
backpressure               Upstream and AXI backpressure                      2
reset_mid_traffic          Reset under traffic, access in the first cycle     6
random_serial              Every prediction over long random runs             5
random_concurrent          Data, isolation and order under load               4
r1_victim_spacing          Read and partial write of a victim, 0 to 4 cycles  5.3
r3_replay_miss             Waiters that miss on replay                        4.1
r4_room_backpressure       Merged reads with the response port closed         8.3
s1_clean_inv_victim        Clean-Invalidate right after a victim draw         3.5
conflict_uncached          Conflict served uncached and counted               5.6
locked_redraw              Four locked draws then uncached                    5.4
usable_ways_runtime        Usable ways lowered with lines in upper ways       5.3
reset_first_cycle          Port closed until clear and keys                   6
partition_min_limit        Sum of minimums limited                            7.1
dirty_victim_reread        Dirty victim read again before its write-back      4.2
victim_in_read_pipe        Victim read in the data pipeline                   4.1
lat_hit                    Read-hit latency, at most 10 cycles                10
bw_hits                    Hit bandwidth from four domains, at least 90%      10
miss_stream                Read misses at 150 ns, at least 0.5 lines a cycle  10
dirty_miss_stream          All-dirty misses, at least 16 / (T_w + 16)         10
t5_miss_budget             Clean-victim misses at 150 ns, at least 0.5        10
isolation_with_writes      Hit p99 beside dirty write misses, B held 1 us     8
t4_retry_isolation         Hit p99 beside two partitions at their maximum     8.2
t3_wbb_wait_bound          Replay grant of every request that waits for a     8.5
                           write-back entry within the bound, beside dirty
                           misses of two partitions, uncached writes and
                           Clean-Invalidate hits on dirty lines
min_sum_saturated          Minimums summing to TRACKERS - 1, all saturated    8.2
t1_victim_rewrite          Write and clean of a victim line, 0 to 4 cycles    4.2
t2_retire_race             Decisions around a last R beat and a B response    4.1
parked_younger_index       Held miss, younger one of another partition moves  4.1
parked_younger_queued      Held miss, younger one of another partition held   4.1
parked_clean_inv           Clean-Invalidate held by its partition maximum     3.5
install_read_err           Read error on an install, entry drawn again        9
u2_locked_uncached         Read waits for an entry, replays into four locked  5.4
                           draws, no entry leaked afterwards
u2_conflict_uncached       Read waits for an entry, replays into a conflict   5.6
                           after usable ways are lowered
u4a_clean_inv_hit          Clean-Invalidate hit with the buffer full,         3.5, 8
                           answered after its B, hit p99 of another
                           partition
u4b_free_race              Install decided around the B that frees an entry,  4.2
                           one memory write per line
u4c_uncached_write         Uncached write with the buffer full, answered      3.6
                           after its own B
u5_wb_err_read             Reads waiting on a failing write-back, one         9
                           MEM_ERR each, buffer usable afterwards
wbb_clean_inv_miss         Clean-Invalidate miss behind a write-back in the   3.5
                           full buffer
wbb_random_dirty           All-dirty random traffic, B delayed 100 to 400     4
                           cycles, write errors, response backpressure
wbb_hits_beside_uncached   Hit p99 of one partition beside uncached writes    8.5
                           of another that keep the buffer full
wbb_clean_inv_wait         Clean-Invalidate hit on a dirty line waits with    8.5, 7
                           the buffer full, counted once, answered after its
                           B, and a read of the line waits behind it
wbb_walker_first           Entry freed while a walker operation and misses    8.5
                           decided before it wait goes to the walker
wbb_random_small           Random traffic on the two-entry buffer with slow   8.5, 4
                           writes and a region moved, data checked and no
                           request left waiting
v1_refresh_replays         Key refresh with a read on every tracker, partial  6.4, 8.5
                           Writes and merged waiters among them and misses
                           waiting for a write-back entry, every request
                           answered, old lines miss (finding V1)
v2_wb_err_installed        Installed miss and its waiter behind another       9
                           domain's failing write-back of the line answered
                           MEM_ERR, then each domain reads the line from
                           memory (finding V2)
v3_tracker_min             Decision-to-AR wait of a partition at its minimum  8.2
                           beside one streaming at its maximum, tracker rule
                           checked at every AR (finding V3)
v4_walk_dirty_stream       Region walk beside dirty write misses of its own   8.4, 8.5
                           partition ends within its bound (finding V4)
index_stats                Set indices used by the tag stage against the      5.1
                           model, chi-square of each skew and of the pair
victim_stats               Victims of partitions of 1, 3 and 8 regions lie    5.4
                           in their regions and follow the generator,
                           chi-square over entries and regions
index_model                Index function over 14 million addresses,          5.1
                           chi-square at 2,048 and 128 sets, keys that
                           differ by a period-two word give unrelated
                           set indices
relocation_serial          Serialized traffic on three sets per skew, with    5.2, 5.7
                           0 to 3 relocation attempts and both tie-break
                           modes, every placement, relocation, victim and
                           conflict eviction predicted, relocation and
                           per-domain conflict counters
usable_ways_lowered        Usable ways lowered to 8 halfway through           5.3
                           ``relocation_serial`` traffic, lines in the upper
                           ways keep hitting
relocation_miss_in_flight  Relocation moves the tag of a read whose memory    5.7
                           read is outstanding, the line then hits with its
                           own data
conflict_eviction          Conflict choice skips the tag of a fill in         5.7
                           flight that it would pick otherwise (finding R2)
conflict_locked            One-region partition with its entry held: four     5.4, 5.6
                           locked draws then uncached within a bound, and a
                           conflict without candidates served uncached
                           after every relocation attempt fails (finding R7)
conflict_region_removed    Region of a conflict's choice removed by a         5.7, 8.4
                           PART_REGIONS write swept from 8 cycles before
                           the decision to 3 after, every install, walk
                           write-back, walked line and data predicted
conflict_empty_partition   Miss of a partition without regions into full      5.6, 5.7
                           sets, 0 to 3 idle cycles behind a hit or
                           Clean-Invalidate of an installing partition,
                           every later placement of both partitions
                           predicted
a1_tracker_minimum         A partition below its minimum issues its ARs       8.2
                           while another partition holds every other
                           tracker (model case A1)
a2_walk_wbb_first          Walk of a dirty region ends within one write       8.4
                           round trip per line while write misses keep the
                           write-back buffer full (model case A2)
mode_change_concurrent     Usable ways, tie-break and relocation changed      7.1
                           under concurrent traffic, data checked
conflict_rate              Installs per conflict at 10 and 9 usable ways,     5.7
                           within 15% of ``dv/model/buckets.py``
walk_serial                Regions removed one, two back to back and two in   8.4
                           one write, dirty lines written back, walked lines
                           read from memory, installs drawn from the new
                           bitmap, adds of walked or owned regions refused,
                           a partition left without regions served uncached
walk_reset                 Region removed in the first cycle after reset,     8.4, 6
                           from random RAMs and over dirty lines lost in the
                           reset (finding R5), reset in the middle of a walk
                           with an APB read in the first cycle after it
walker_hot_line            Region removed under a hot line whose read is      8.4
                           outstanding: new requests of the partition wait
                           for the read, another partition is admitted, the
                           walk ends while the line is still read, and the
                           line and the region's lines are read again from
                           memory (finding S5)
walk_failed_writeback      Two dirty copies of a line in a walked region,     8.4, 9
                           the first write-back failing with its B held
                           until the walker has passed both: both copies
                           written back, MEM_WRITE_ERR and ERR_ADDR, Reads
                           of the line by both domains miss, counters
walk_err_waiters           The walk_failed_writeback case with Reads of the   8.4, 9
                           line by a third domain before and after the
                           second walker operation and one cycle after the
                           failed B: all answered MEM_ERR in order, those
                           behind it after its write-back, no memory read
walk_err_wbb_wait          The same with the write-back buffer full of held   8.4, 8.5
                           write-backs when the second walker operation
                           replays: it writes its copy back once an entry
                           is freed, the Read behind it answered MEM_ERR
walk_err_squash            Three copies of a line walked, the first           8.4, 9
                           write-back failing: three writes of the line in
                           entry order, every copy's Read misses
region_reassign            Regions moved between two partitions under         8.4
                           random traffic, every install in a region its
                           partition owned, data and memory checked
stash_partition            Stashes predicted with their victims, then a       3.4, 5.4
                           stash flood of one partition leaves every line of
                           the other hitting with no memory read
r6_min_raise               Minimum raised while another partition holds       8.2
                           every tracker, credits and trackers never above
                           TRACKERS (finding R6)
domain_move                Lines of a moved domain still hit, and requests    8.1
                           queued when it moves keep per-address order
part_victim_stats          Victims of partitions of 4 and 8 regions, left     5.4
                           after regions were walked, chi-square over
                           entries and regions
partition_shares           Four saturating partitions at 4:2:1:1, share of    8.1
                           response beats and p99 hit latency
r11_reloc_isolation        Hit p99 of three partitions beside one missing at  8, 5.7
                           9 usable ways with relocation on, against each
                           alone, with the fourth idle and with relocation
                           off (finding R11)
refresh_command            Refresh by command, every walk write-back          6.4
                           predicted, a write-back error during the walk,
                           old lines miss, placements and victims under the
                           new keys from generator output 0
refresh_threshold          Refresh when CNT_CONFLICTS reaches the threshold,  6.4, 5.7
                           counter cleared at the swap, threshold zero
refresh_key_request        Refresh waiting for a committed set, KEY_REQUEST,  6.4
                           requests served meanwhile, second command ignored
refresh_after_reset        Refresh commanded in the first cycle after reset,  6.4
                           from random and from dirty RAM contents, no
                           memory traffic (finding R5)
refresh_traffic            Three refreshes under random traffic, requests     6.4
                           accepted during the walk answered after it
refresh_outstanding        Refresh with every tracker reading, merged         6.4, 9
                           requests and a read error, dirty data in memory,
                           no old line hits
refresh_failed_writeback   Refresh over 43 dirty lines, two of them copies    6.4, 9
                           of one line whose first write-back fails with
                           its B held: every dirty copy written back once,
                           every line read by its domain misses
reset_mid_refresh          Reset in the walk and the drain of a refresh and   6.1
                           in a region walk, access in the first cycle
reg_reset_values           Reset value of every register and field, twice     7
reg_access                 Read-only, write-only, RW1C, unmapped addresses,   7
                           ignored address bits and data bits
reg_illegal                Every PSLVERR case, nothing changed                7, 2.5
reg_domain_conflicts       Per-domain conflict counters, at most four wait    7
                           states
reg_counters               Every counter against the scoreboard after a       7
                           mixed serialized run
reg_irq                    Set, mask, enable and clear of each cause          7.1
reg_header                 ``sw/dbl_regs.h`` offsets and fields against the   7
                           map
random_all_features        Every feature at once under random traffic, data,  3 to 9
                           isolation, order and memory checked
cover_refresh_walk         Refresh commanded while a region walk scans, its   6.4, 8.4
                           walk started after the region walk, old lines
                           miss
cover_release_queue        Install read errors on every tracker at once,      9
                           entries released one at a time, MEM_ERR answers
cover_draw_wait            Relocation and conflict traffic beside bitmap      5.7, 7.1
                           writes of another partition, data checked
cover_uncached_wait_err    Uncached write behind a walker write-back whose    3.6, 9
                           write response fails, answered MEM_ERR
order_hit_before_miss      Read hit behind eight queued partial Writes, then  4.1
                           another domain's Read miss of its line one cycle
                           later, 32 times, hit answered first
order_hit_before_uncached  The same with the later Read served uncached by a  4.1, 3.6
                           partition without regions
order_random_fast_memory   Random traffic on 16 lines from six domains with   4.1
                           memory answering in 1 to 6 cycles, order of
                           every response
walk_hot_reader            Region removed while another partition keeps 16    8.4
                           Reads of a line whose miss entry holds an entry
                           of the region, pause bound, answer and walk end
sparse_miss_stream         Read-miss stream into one region of clean lines    10
=========================  =================================================  ==========

The write-back buffer tests hold write responses in the memory model and
release them one address at a time, so a request is seen waiting for an entry
or for a given write. A request waiting for a write must be answered after the
B of that write, with memory holding the line by then. Every line the directed
tests write is new and written once, so it must reach memory exactly once (as a
write-back, an uncached write or the write of the final Clean-Invalidate), and
memory must hold its data at the end. Once the slice is idle, write responses
are held again and as many writes as the buffer has entries must reach memory,
so an entry that was never given back shows as a missing write.

The tracker monitor checks every read at the port: its ARID is below
``TRACKERS``, it is not bound while outstanding nor in the cycle of its
previous last R beat, and at most ``TRACKERS`` reads are outstanding. Tests
that set partition limits (``v3_tracker_min``, ``min_sum_saturated``,
``r6_min_raise``) also check the tracker rule of interface section 8.2 in the
first cycle of each AR, with the read charged to the partition of the oldest
open request of its address, and they check the miss-entry rule at
admission. Every hit-latency run prints its latency in three phases from the
ports and the decision record: acceptance to admission grant, grant to
decision, and decision to first response beat.

``v1_refresh_replays`` keeps reads outstanding for 3,000 cycles and holds
write responses for 600, so the refresh is commanded with ``TRACKERS`` reads
at memory, a full write-back buffer and misses waiting for an entry. A
stimulus check fails the run otherwise. ``v2_wb_err_installed`` expects the
rereads to return what memory holds, one memory read for each domain and a
hit for domain 1's second reread. ``v3_tracker_min`` gives partition 1 a
minimum of 8 (half the trackers at the formal size) and sends bursts of that
many misses, first alone and then while partition 0 keeps ``MISS_ENTRIES``
misses open. Alone, every probe's AR handshake must follow its decision
output within two cycles (interface section 8.2, counted from the registered
decision output, one cycle after the decision). Under load the wait may
exceed its largest value alone by at most 8 cycles, because the AR port and
the resolution of older victims are shared. ``v4_walk_dirty_stream`` fills
three regions of partition 1 with dirty lines, walks one with the partition
idle, then removes another while the partition streams full-line writes at a
write latency of 200 cycles. The walk must end within
``T_r + W + 32 + ceil(L / 4) * (2 * W + 32)`` cycles, where ``L`` is the
region's entries, ``T_r`` the read latency, ``W`` the write round trip plus
16 cycles (interface section 10) and 4 the walker's pool slots (one at the
formal size).

``walk_hot_reader`` gives partition 0 region 0 only and partition 1 regions
8 to 15. Domain 20 (partition 1) reads line X, then domain 10 (partition 0)
misses on X into region 0 with its read held 200 cycles, and domain 20 keeps
16 Reads of X outstanding from then on, so they join domain 10's miss entry.
200 cycles after that read returns, region 0 leaves partition 0 and region 1
joins it, and domain 10 reads a new line. Its admission must come within the
pause bound ``D`` of interface section 8.4, computed from the longest round
trips of the run, plus one round of the arbiter (31 grants at reset
weights). Its last response beat must follow within the service of one Read
miss built from interface section 10 and 8.2: the 10 cycles of an unloaded
hit, the AR within two cycles of the decision, the read round trip and one
more beat. ``STATUS.WALK_BUSY`` must clear within 20,000 cycles, a limit of the
test, because the specification bounds only the pause. ``sparse_miss_stream``
fills one region with four Reads per entry before its stream and counts the
rate as ``miss_stream`` does, with the first R beat 60 cycles after the AR
handshake. At 128 KB it is held to the one-region rate of interface section
10 instead of the port rate.

``t3_wbb_wait_bound`` runs with a write latency of 200 cycles. Each address
carries one request at a time, so a request whose replay is granted has waited
for a write-back entry. The hand-off is not visible, so the wait is counted
from the first decision in the decision record of the testbench to the replay
grant, and the bound of interface section 8.5 is raised by the 5 cycles that
interface section 10 allows between a hand-off and the grant. ``T_w`` is the
longest AW-to-B round trip seen at the port in the run, and ``N`` counts the
requests decided earlier whose own replay grant falls after the decision.
Entries are handed over in decision order, so no replay may be granted more
than four cycles after that of a request decided later. The run must show at
least one wait, and memory must hold writes of three quarters of the entries
on average over the loaded cycles.

``wbb_hits_beside_uncached`` measures hits as ``isolation_with_writes`` does.
Partition 2 has no region and a maximum of ``TRACKERS / 2``, and it keeps
three eighths of the pool in uncached writes at a write latency of 400 cycles.
``wbb_clean_inv_wait`` reads the counters while the Clean-Invalidate waits (one
hit and no miss), again while the read behind it waits (one hit and one miss)
and once both have been answered (no further count, with installs, evictions
and write-backs as the model predicts). ``wbb_walker_first`` removes a region of partition 1 while every
entry holds a write of partition 0 and several of its misses wait, then frees
one entry. The write that follows must be a line of the walked region.
``wbb_random_small`` runs at the formal size with a write latency of 300
cycles and moves one region under the traffic. A request still open after
twice the time that every request ahead of it could take with one write and
one read round trip each is taken as waiting forever.

``u4b_free_race`` takes the decision cycle from the decision record of the
testbench and must cover offsets -2 to 2 from the freeing B. The hit latency of
``u4a_clean_inv_hit`` is counted from the admission grant and may grow by at
most 4 cycles under load. It is measured beside the waiting Clean-Invalidates
alone, and again with their partition streaming dirty write misses, limited to
half the pool because a full pool closes the request port to every partition.
In ``wbb_random_dirty`` one line address in a hundred fails every write,
requests to those lines may be answered MEM_ERR or OKAY with undefined data,
and the lines are left out of the final memory compare.


``partition_shares`` gives partitions 0 to 3 weights 4, 2, 1 and 1 and one
closed-loop source of random read hits each. A source sends a new request as
soon as one of its own is answered, and it keeps its part of the response room
(``RSP_ROOM / 2`` reads shared by weight) plus four requests outstanding. The
share of each partition is its count of responses in a window of 20,000
cycles after 2,000 cycles of warm-up, and it must lie within 10% of its weight
share (0.5, 0.25, 0.125 and 0.125). The p99 latency from admission grant to
first response beat of the requests granted in the window may exceed the
partition's p99 alone by at most 4 cycles. Alone, a source keeps the whole
room and eight requests outstanding, so its queue is never empty either. A
run in which any queue held no request in more than 10% of the window is a
stimulus failure. ``r11_reloc_isolation`` runs the same sources with
partition 3 missing at 9 usable ways with three relocation attempts. Its 13
regions are filled first, and its misses then index four sets of each skew,
because random misses at that load almost never find both sets full. At
least half of the misses in the window must be conflict events, and the test
reports the conflicts and relocations of the window. Because the loaded
sources keep fewer requests outstanding than a source alone, the same three
sources also run with partition 3 idle, and again beside the same misses with
relocation off. Each p99 beside the relocating misses may exceed either
figure by at most 4 cycles. With partition 3 idle the three sources fill the
response room, so that figure is no tighter than the one alone, while the run
with relocation off holds the same room and differs only in relocation.

``r1_victim_spacing``, ``dirty_victim_reread`` and ``t1_victim_rewrite`` send
a batch whose first install evicts a dirty line and whose later requests
install that line again. The batch is sent only when the reinstall chooses
the same skew and way whether or not the victim's tag has been written
invalid, by the rule of ``conflict_empty_partition``. A victim found at
random at full size sits alone in its home set, usually in way 0, and a
reinstall into that set is never stable, so a random search rarely ends
there. The search therefore steers the victim instead. The next draw must
land on a dirty line of the domain whose home set holds another line. Where
only the draw after it lands on such a line, a full-line write taken from
the output before is placed beside it in its home set, chosen with the model
so that the counts or the tie-break put it there. Clean-Invalidates, which
consume no generator output, then empty the victim's set in its other skew,
so the reinstall goes there while the victim's way is still busy.

``conflict_region_removed`` takes the decision cycle of the conflict from the
decision record of the testbench and the cycle of the write's access phase
from the APB master. A conflict decided after the access phase must choose
among the tags of the remaining regions, and one decided in or before it may
choose either way. The write starts from the same edge as the request, its
delay is corrected after every round, and at least 8 offsets from -6 to 2
cycles must be reached. The walk of the removed region follows the conflict in
the model, and 8 of its lines, the conflict's line and both possible victims
are read back. A round in which a late conflict takes the removed region
reads the line once more, expects a miss, and resets the slice before the
next offset.

``conflict_empty_partition`` runs 512 rounds. In each, a
miss M of partition 0 or 1, either a conflict in the sets of the empty
partition's line X or an install elsewhere, is followed after 0 to 3 idle
cycles by a hit or Clean-Invalidate H of the same partition, then after 0 to 3
idle cycles by the miss X, whose two sets are full, and by a miss of M's
partition right behind it. M's entry is held until its last R beat when M
reads memory. A request that waits for a write-back entry (interface
specification, section 8.5) is predicted again, in decision order, when it is
decided on its replay. A full-line Write M holds its entry only until its data is written,
which may come before or after the later misses are decided, so a batch is
not sent when a later prediction changes with that entry held. Batches in
which a draw could be locked, or a skew choice or way depends on a tag being
written invalid, are not sent either. A tag whose entry was
drawn as a victim, or whose line a Clean-Invalidate of the batch hit, is
neither valid nor invalid until its invalidation is written (interface
specification, section 5.3). A later miss of the batch that would take that
way as its install way in the serialized model takes another invalid way in
the slice when it is decided first, so its tag lands elsewhere and
later conflict choices number their candidates differently. After each batch the install commands, memory
traffic, counters and ``CNT_DOMAIN_CONFLICTS`` of the empty partition's
domain are checked, and the tags of X's sets are read, followed by conflicts
of both partitions in those sets. A failing round resets the slice and the
sweep goes on.

``random_all_features`` runs four domains in three partitions (domains 0 and 1
share partition 0) on a small pool of lines with reads, writes, stashes,
Clean-Invalidates and malformed requests, while the response port and every
AXI channel are backpressured. Under the traffic, usable ways are lowered and
raised with 1 to 3 relocation attempts, a region moves to another partition
through the walker, a key refresh is commanded, and the slice is reset with
requests in flight. A read held on the port from the first cycle after the
reset must be accepted in the first ready cycle, and the partitions are set
up again while traffic runs. A few lines fail every memory read and a few
every memory write. Well-formed requests to them may be answered MEM_ERR,
their owner's copy follows the responses in order, and a line whose writes
fail is written full-line only and left out of the final memory compare. In
the 128 KB build each domain also owns lines that index two sets of each
skew, more than those sets hold, so conflicts and relocations occur there
too. At the formal size only ``WAYS`` is a legal usable count, so the mode
writes change only the relocation attempts and the tie-break.

The table below lists the tests of walker Clean-Invalidates and port requests
that wait behind a failed memory access of their line.

==========================  ================================================  ==========
Test                        Checks                                            Spec
==========================  ================================================  ==========
walk_failed_read            Region walked while another partition's Read of   8.4, 9
                            a line fails (an installing Read behind a dirty
                            copy, an uncached Read behind a clean one): the
                            Read and the port Reads before and after the
                            walker's operation answered MEM_ERR, the
                            walker's operation cleans the copy, a later
                            Read of the owner misses and reads memory
walk_failed_uncached_write  The same behind a failed uncached Write of a      8.4, 9
                            partition without regions, partial strobes
                            with a dirty copy and full-line with a clean one
walk_failed_read_fast       ``walk_failed_read`` with every access answered   8.4, 9
                            at the memory model's minimum latency and the
                            read error returned as soon as the walker's
                            operation is counted
port_ci_err_chain           Port Clean-Invalidate of one domain behind        3.5, 9
                            another domain's failed write-back of the line
                            answered MEM_ERR, a later Read of the domain
                            hits with its own data
walk_err_victim_wb          Walker operation behind a Read whose install      8.4, 9
                            evicts another domain's dirty copy of the line
                            and whose write-back fails: no read of the line,
                            the Read answered MEM_ERR, then the walker's
                            write-back of its own copy
err_flag_reuse              Every miss entry taken again after a failed       9, 8.5
                            chain, first by uncached Writes that wait for
                            write-back entries and then by uncached Reads,
                            every response OKAY
refresh_failed_read_write   Key refresh commanded while the region walk's     6.4, 8.4
                            operations on two dirty copies wait behind a
                            failed Read and a failed uncached Write: the
                            refresh walk has no operation left on them
                            (``CNT_HITS`` plus ``CNT_MISSES``), both copies
                            written back, later Reads miss
==========================  ================================================  ==========

In these tests the memory model fails one access of the line and holds its
response until the test releases it. In the walker tests the region is
removed only after the failing access is held, and the response is released
only after ``CNT_HITS`` plus ``CNT_MISSES`` has counted every walker operation
of the region, so the operation on the line has been decided while the line's
miss entry was active and has joined it. ``STATUS.WALK_BUSY`` must stay set
while the response is held, and the walker's write-back of a dirty copy must
carry the owner's data. In ``walk_failed_read`` and
``walk_failed_uncached_write`` it must also follow the failed access's last R
beat or B at the memory port. A key refresh walk starts only after every miss entry has
retired (interface section 6.4, steps 2 and 3), so a refresh walk's operation
cannot wait behind a port request's failed read or uncached write.
``refresh_failed_read_write`` therefore commands the refresh while a region
walk's operations wait, and a copy that they leave valid shows as an extra
operation of the refresh walk.

3. Placement Statistics
=======================

The set indices and the victim draws are checked with Pearson's chi-square
test against a uniform distribution, and the independence of the two skews
with the chi-square test of a contingency table of skew-0 by skew-1 set
groups. A statistic fails when it exceeds its upper critical value. The tests
of one run share a family-wise level of 1%, each being run at 1% divided by
their number, so a correct slice fails a run by chance less than once in a
hundred runs. The critical values are computed by inverting the chi-square
distribution (incomplete gamma function by series or continued fraction, then
bisection) in ``dv/model/index_stats.py`` and in the testbench alike.
Neighbouring sets or entries are merged into equal bins of a power of two
until every bin expects at least five samples.

``index_model`` runs ``dv/model/index_stats.py``, which evaluates the index
function of the specification with NumPy after checking it against
``dv/unit/perm/gen_vectors.py`` on 4,096 inputs. It takes six key pairs (keys
0 and 1, two random pairs, and a random key beside each key that differs from
it by 0x5555555555555555, 0xAAAAAAAAAAAAAAAA or 0xFFFFFFFFFFFFFFFF), domains
0x00, 0x5A and 0xFF, and three streams of 262,144 line addresses each:
sequential from a random base, random, and one line in every 4 KB page. Each
of the 54 cases is tested at 2,048 and at 128 sets. For the three period-two
pairs the number of addresses that take the same set under both keys is also
tested against the 1/``SETS`` of two unrelated functions, with one degree of
freedom. A schedule that adds ``KH`` in every round maps such keys to one
function, so every address would take the same set. This gives 378 tests over
14,155,776 addresses. ``gen_vectors.py`` itself checks that the key schedule
has rank 64 over GF(2), and its vector file holds a random key beside its
three period-two neighbours at the same tweak and input, which
``perm_vectors`` and the permutation unit test compare with the RTL.

``index_stats`` sends 4,096 reads of new lines, under two key sets from two
domains, half of them sequential and half random. Every pass through the index
stages, replays included, is compared with the model, and the first passes are
counted. ``victim_stats`` gives partitions 1, 2 and 3 one, three and eight
regions and sends 4,096 reads of new lines from each. Every install command
must name an entry in its partition's regions, drawn from one of the next 16
generator outputs in decision order, and the install count must match
``CNT_INSTALLS``. Entries are tested within each partition, and regions
within each partition of more than one region.

The table below gives the tests, their samples and their critical values.

============  ======  ======================================  =========  =====  =======  ============
Test          Build   Statistic                               Samples    df     Level    Critical
============  ======  ======================================  =========  =====  =======  ============
index_model   Python  Each skew, 2,048 sets                   262,144    2,047  2.65e-5  2,315.94
index_model   Python  Each skew, 128 sets                     262,144    127    2.65e-5  201.88
index_model   Python  Skew pair, 16 x 16 groups               262,144    225    2.65e-5  321.16
index_model   Python  Equal set under period-two key pairs    262,144    1      2.65e-5  17.66
index_stats   full    Each skew, 512 bins of 4 sets           4,096      511    3.33e-3  601.97
index_stats   128 KB  Each skew, 128 sets                     4,096      127    3.33e-3  174.48
index_stats   formal  Each skew, 4 sets                       4,096      3      3.33e-3  13.71
index_stats   all     Skew pair, 8 x 8 groups (4 x 4 formal)  4,096      49, 9  3.33e-3  80.09, 24.69
victim_stats  128 KB  Partition 1, 128 entries                4,096      127    2.00e-3  177.74
victim_stats  128 KB  Partition 2, 384 entries                4,096      383    2.00e-3  467.53
victim_stats  128 KB  Partition 3, 512 bins of 2 entries      4,096      511    2.00e-3  607.88
victim_stats  full    Partition 1, 512 bins of 4 entries      4,096      511    2.00e-3  607.88
victim_stats  full    Partition 2, 768 bins of 8 entries      4,096      767    2.00e-3  884.59
victim_stats  full    Partition 3, 512 bins of 32 entries     4,096      511    2.00e-3  607.88
victim_stats  both    Regions of partitions 2 and 3           4,096      2, 7   2.00e-3  12.43, 22.60
============  ======  ======================================  =========  =====  =======  ============

4. Coverage
===========

4.1 Measurement
---------------

``make coverage`` measures line, branch and cover-point coverage in Verilator,
because the team's simulator counts neither lines nor branches. The top-level
testbench is built at the three sizes with ``--coverage-line`` and
``--coverage-user`` (toggle coverage off) and runs ``dv/tests/tests.list``
through ``dv/run_tests.py --coverage``, while the unit testbenches of
``dv/unit/`` are built and run the same way. ``dv/coverage/check.py`` merges
the data files with ``verilator_coverage``, keeps the points of ``rtl/`` and
prints the figures of each file and of the whole.

A line point is one of Verilator's statement blocks, and a branch point is
one arm of an ``if`` or of a conditional operator. The points of one source
location are merged over instances, sizes and testbenches, so a generate
branch of one size counts once. The target fails when any of the conditions
below holds:

* Fewer than 90% of the line points or of the branch points are hit.
* A cover point of ``dv/tb/dbl_cov.sv`` is not hit.
* A build fails, a test fails outside ``dv/tests/known_issues.list``, or a
  run that passed left no data file.
* An exclusion matches no point.

A failing run ends with ``$fatal`` and writes no data, so a known issue that
fails adds nothing to the figures. Points are excluded only in
``dv/coverage/exclusions.txt``. Each line there names the file, the line
range, the kind of point (``if``, ``else``, ``cond_then``, ``case`` and so on,
or ``*`` for every kind) and the reason. The merged data, the annotated
sources and the list of points not hit are written to
``build/coverage/report``.

``COV_JOBS`` sets the parallel tests and unit builds, and ``COV_UNIT_THREADS``
the compile jobs of each unit build. Both default to ``THREADS``.

4.2 Cover points
----------------

The cover statements sit in ``dv/tb/dbl_cov.sv``, which is bound into
``dbl_top`` in the coverage builds only (``dv/coverage/cover.f``). The table
below gives each cover point, the event it counts and the test written to hit
it. Other tests hit most of them as well.

=========================  ====================================================  ==========================
Cover point                Event                                                 Test
=========================  ====================================================  ==========================
c_victim_in_read_pipe      An install draws the entry of a read hit whose data   victim_in_read_pipe
                           command has not yet left the data pipeline
c_dirty_victim_reread      A tracker holds the address of a victim whose         dirty_victim_reread
                           write-back waits for its write response
c_reloc_miss_in_flight     A relocation moves the tag of an address with an      relocation_miss_in_flight
                           active tracker
c_refresh_trackers_full    Admission stops for a key refresh while every         refresh_outstanding
                           tracker is active
c_region_remove_locked     A region leaves a bitmap while a tracker holds one    region_reassign
                           of its entries
c_merge                    A request merges into the tracker of its address      merge
c_replay_miss              A replayed waiter misses and becomes the primary      r3_replay_miss
                           (finding R3)
c_give_up_uncached         The fourth locked draw serves the request uncached    conflict_locked
                           (finding R7)
c_conflict_evict           A conflict choice installs over a picked entry        conflict_eviction
c_relocation               A relocation moves a tag to its other skew            relocation_serial
c_wbb_full                 An install waits for a free write-back entry          wbb_random_dirty
c_walker_pause             A partition held by the walker has a request queued   region_reassign
c_reset_mid_traffic        Reset asserted while a tracker is active              reset_mid_traffic
c_axi_read_error           An R beat with an error response is taken             mem_read_err
c_axi_write_error          A B response with an error is taken                   mem_write_err
c_apb_pslverr              An APB access ends with PSLVERR                       reg_illegal
=========================  ====================================================  ==========================
