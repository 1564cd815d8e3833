==========================================
Dibbler-LLC Slice Interface Specification
==========================================

1. Overview
===========

The Dibbler-LLC slice is one 2 MB bank of a memory-side last-level cache that
follows *MIRAGE: Mitigating Conflict-Based Cache Attacks with a Practical
Fully-Associative Design* (USENIX Security 2021). Tags sit in two skews indexed
by keyed permutations of the line address and the requesting domain. Every
valid tag points to a data entry, and every valid data entry points back to its
tag. A miss installs its tag in the less loaded of its two candidate sets and
takes a data entry drawn at random from its partition's regions, so the line
that is evicted does not depend on the address installed.

The slice has one clock (``i_clk``) and one synchronous active-low reset
(``i_rst_n``). It has an upstream request and response channel, an AXI4 master
to memory, an APB4 register port and one interrupt output.

1.1 Configurations
------------------

Three geometries are built from the same RTL. The file list of a build sets
the define that selects one of them in ``dbl_pkg``. The table below gives
their figures.

=====================  ===========  ==============  ==============
Figure                 Full size    Layout size     Formal size
=====================  ===========  ==============  ==============
Define                 (none)       DBL_CFG_LAYOUT  DBL_CFG_FORMAL
Capacity               2 MB         128 KB          1 KB
Data entries (64 B)    32,768       2,048           16
Entries per region     2,048        128             1
Sets per skew          2,048        128             4
Ways per skew          12           12              3
Miss entries           40           40              6
Trackers               32           32              4
Write-back entries     16           16              2
Request pool slots     64           64              8
=====================  ===========  ==============  ==============

In the rest of this document ``SETS``, ``WAYS``, ``ENTRIES``,
``MISS_ENTRIES``, ``TRACKERS``, ``WBB_ENTRIES`` and ``POOL_SLOTS`` stand for
the figures of the build.
``SET_W``, ``WAY_W`` and ``FPTR_W`` are the base-2 logarithms of ``SETS``,
``WAYS`` rounded up and ``ENTRIES``. ``OFFSET_W`` is ``FPTR_W - 4``.

2. Ports
========

2.1 Clock and reset
-------------------

The table below lists the clock and reset.

============  =========  =====  ==========================================
Port          Direction  Width  Description
============  =========  =====  ==========================================
i_clk         in         1      Clock, 400 MHz target
i_rst_n       in         1      Synchronous reset, active low
============  =========  =====  ==========================================

2.2 Request channel
-------------------

A request is one or more beats transferred while ``i_req_valid`` and
``o_req_ready`` are both high. The beat with ``i_req_last`` high ends the
request. Fields other than data and byte enables are taken from the first beat.
The table below lists the request ports.

=============  =========  =====  ==========================================
Port           Direction  Width  Description
=============  =========  =====  ==========================================
i_req_valid    in         1      Beat valid
o_req_ready    out        1      Beat accepted when high with valid
i_req_op       in         2      Opcode (section 3.1)
i_req_addr     in         42     Line address (byte address bits 47:6)
i_req_domain   in         8      Security domain
i_req_id       in         8      Requester tag, returned in the response
i_req_data     in         256    Write data, beat 0 holds bytes 0 to 31
i_req_be       in         32     Byte enables of the beat
i_req_last     in         1      Last beat of the request
=============  =========  =====  ==========================================

``o_req_ready`` is low during reset, during the RAM clear that follows reset,
until a key set is active (section 6.3) and while the request pool has no
free slot beyond those kept for the region walker (four, or one at the formal
size, section 8.4). It
does not depend combinationally on ``i_req_valid``.

2.3 Response channel
--------------------

A response is one or two beats with the same ``o_rsp_id``. The beats of one
response leave on consecutive transfers, and ``o_rsp_last`` marks the last.
The table below lists the response ports.

=============  =========  =====  ==========================================
Port           Direction  Width  Description
=============  =========  =====  ==========================================
o_rsp_valid    out        1      Beat valid
i_rsp_ready    in         1      Beat taken when high with valid
o_rsp_id       out        8      Requester tag of the request
o_rsp_status   out        2      Status (section 3.2)
o_rsp_data     out        256    Read data, beat 0 holds bytes 0 to 31
o_rsp_last     out        1      Last beat of the response
=============  =========  =====  ==========================================

Once ``o_rsp_valid`` is high, the beat and its fields hold until it is taken.

2.4 AXI4 master
---------------

The memory port is an AXI4 master with 256-bit data, 48-bit byte addresses
and 5-bit IDs. Every burst is one line: ``AxLEN`` 1, ``AxSIZE`` 5 (32 bytes),
``AxBURST`` INCR and an address aligned to 64 bytes. The slice drives only the
signals in the table below. A memory controller that needs ``AxCACHE``,
``AxPROT``, ``AxLOCK`` or ``AxQOS`` ties them off.

==============  =========  =====  ==========================================
Port            Direction  Width  Description
==============  =========  =====  ==========================================
o_axi_awvalid   out        1      Write address valid
i_axi_awready   in         1      Write address ready
o_axi_awid      out        5      Write-back buffer entry
o_axi_awaddr    out        48     Line address with six zero bits
o_axi_awlen     out        8      Always 1
o_axi_awsize    out        3      Always 5
o_axi_awburst   out        2      Always INCR
o_axi_wvalid    out        1      Write data valid
i_axi_wready    in         1      Write data ready
o_axi_wdata     out        256    Write data
o_axi_wstrb     out        32     Write strobes
o_axi_wlast     out        1      Second beat
i_axi_bvalid    in         1      Write response valid
o_axi_bready    out        1      Write response ready
i_axi_bid       in         5      Write response ID
i_axi_bresp     in         2      Write response
o_axi_arvalid   out        1      Read address valid
i_axi_arready   in         1      Read address ready
o_axi_arid      out        5      Tracker index
o_axi_araddr    out        48     Line address with six zero bits
o_axi_arlen     out        8      Always 1
o_axi_arsize    out        3      Always 5
o_axi_arburst   out        2      Always INCR
i_axi_rvalid    in         1      Read data valid
o_axi_rready    out        1      Read data ready
i_axi_rid       in         5      Read data ID
i_axi_rdata     in         256    Read data
i_axi_rresp     in         2      Read response
i_axi_rlast     in         1      Last beat of the burst
==============  =========  =====  ==========================================

A read's ARID is the tracker that it holds from its AR handshake to its last
R beat (section 8.2), so at most ``TRACKERS`` reads are outstanding and an ID
is used again at the earliest in the cycle after the last R beat of its
previous read. A write's AWID is its write-back entry (section 8.5).

Write data of a burst follows the order of the write addresses. Read data of
different IDs may interleave, and the beats of one ID arrive in order.
``o_axi_bready`` is high whenever ``i_rst_n`` is high. ``o_axi_rready``
depends only on the data store and is low for at most two cycles in a row
while a beat is offered. An ``xRESP`` other than OKAY is an error.

2.5 APB4 slave
--------------

The register port is an APB4 slave with 32-bit data. Section 7 gives the map.
The table below lists its ports.

==============  =========  =====  ==========================================
Port            Direction  Width  Description
==============  =========  =====  ==========================================
i_apb_psel      in         1      Select
i_apb_penable   in         1      Enable
i_apb_pwrite    in         1      Write
i_apb_paddr     in         16     Byte address, bits 1:0 ignored
i_apb_pwdata    in         32     Write data
i_apb_pstrb     in         4      Write strobes
i_apb_pprot     in         3      Protection, ignored
o_apb_prdata    out        32     Read data
o_apb_pready    out        1      Ready
o_apb_pslverr   out        1      Error
==============  =========  =====  ==========================================

Every access completes in its first access-phase cycle (no wait states),
except reads of ``CNT_DOMAIN_CONFLICTS``, which take up to four wait states
(section 7). ``o_apb_pready`` is low during reset and during those wait
states. A write with ``i_apb_pstrb`` other
than ``4'b1111`` returns PSLVERR and changes nothing.

2.6 Interrupt
-------------

``o_irq`` is high while any bit of ``IRQ_STATUS`` is set and enabled in
``IRQ_ENABLE``. It is a level output driven from a register.

3. Requests and Responses
=========================

3.1 Opcodes
-----------

A request names a line address and a domain. The table below gives the
opcodes, the beats each one takes and the beats of its response.

====  ================  =============  ==============  ========================================
Code  Name              Request beats  Response beats  Action
====  ================  =============  ==============  ========================================
0     Read              1              2               Returns the domain's copy of the line
1     Write             2              1               Writes the enabled bytes
2     Clean-Invalidate  1              1               Writes back and removes the domain's copy
3     Stash             2              1               Installs the enabled bytes for the domain
====  ================  =============  ==============  ========================================

A request whose beat count differs from the table is malformed. Its beats are
taken up to and including the beat with ``i_req_last``, only the first two are
kept, and it is answered with the response beats of its opcode and status
REQ_ERR. It changes no cache or memory state, and it raises the MALFORMED
interrupt cause.

A Write or Stash is full-line when all 64 of its byte enables are set.

3.2 Response status
-------------------

The table below gives the status codes.

======  ==========  ==================================================
Code    Name        Meaning
======  ==========  ==================================================
0       OKAY        Completed
1       MEM_ERR     Memory returned an error on a read or write the request needed
2       REQ_ERR     Malformed request
======  ==========  ==================================================

The data of a beat with a status other than OKAY is undefined.

3.3 Read
--------

A Read of line A by domain D returns domain D's copy of A. When the slice holds
no copy for D, it reads A from memory, returns the data and installs it for D.
Copies of one address in two domains are independent. The slice keeps no
coherence between them, and each can be read, written and written back on its
own.

3.4 Write and Stash
-------------------

A Write of line A by domain D merges the enabled bytes into D's copy and marks
it dirty. When no copy exists, a full-line Write installs the new line without
reading memory, and a partial Write reads A from memory, installs it and
merges the bytes. A Stash behaves exactly as a Write and is counted as a
Stash. Both are answered with one beat after the bytes have been merged.

3.5 Clean-Invalidate
--------------------

A Clean-Invalidate of line A by domain D acts only on D's copy. When D holds A
dirty, the line is written to memory and the response waits for the write
response. When D holds A clean, the copy is removed and the request answered.
When D holds no copy, the response waits until no write of A to memory is
pending or queued in the slice, including a write-back that an install in the
slice has already chosen but not yet queued. The response is OKAY unless a
write of A that the request waited on returned an error, in which case it is
MEM_ERR.

After an OKAY response of a Clean-Invalidate, memory holds the last data that
any request of domain D wrote to A before it, and a Read of A by D goes to
memory.

3.6 Uncached service
--------------------

A request that cannot install is served without installing. A Read is
answered with the data read from memory. A Write or Stash is sent to memory as
one AXI write burst with the byte enables as strobes and answered after its
write response. Section 5.6 gives the cases.

4. Ordering
===========

4.1 Per-address order
---------------------

Requests are ordered by the cycle in which their first beat is accepted. For
every line address, responses leave in request order, whatever the domains
and opcodes. Responses to different line addresses may leave in any order.
A Read answered from memory is held at its AR until the responses that
must leave ahead of it have been placed in the response buffer (section 8.2).

A request waits behind every older request to the same line address that
misses, including one of another domain. A domain can therefore see another
domain's miss to an address they both use as added latency. The latency is
bounded by the older request's memory access and is not counted as a
violation of isolation.

4.2 Memory order
----------------

Write-backs of one line address reach memory in the order of the decisions
that created them. A victim's write-back is created by the decision of the
install that draws it, and a Clean-Invalidate hit's write-back by its own
decision. An install's victim is resolved once its metadata shows it clean or
its address and data are in the write-back buffer, and the line of a
Clean-Invalidate hit is resolved in the same way. No victim or line is
resolved, no read is issued, no uncached write is queued and no
Clean-Invalidate is answered while a victim or line of an older decision, of
any address, is unresolved. After the last write-back of an address has its
B response, memory therefore holds the data of the write-back created last.

At most one AXI write per line address is outstanding. A read of an address
is not issued while a write of it that was queued before the read's request
was decided is outstanding or queued. A write-back queued after that decision
(another domain's line evicted by a younger install) may overtake the read, and
the read may then return either value. Write-backs of one address reach memory
in the order they enter the write-back buffer. After a write error the memory
contents of the line are undefined, and a later read returns them with
OKAY. After the
response of a request, a later request of any domain that reads the address
from memory sees every write the slice made to it on behalf of earlier
requests.

5. Placement and Replacement
============================

5.1 Index function
------------------

Each skew has a keyed index function, and the victim generator uses the same
function under its own key. The function ``P(K, T, X)`` maps a 42-bit input
``X`` under a 64-bit key ``K`` and an 8-bit tweak ``T`` to a 42-bit output. It
is a bijection on ``X`` for every key and tweak.

In this section ``rotl(v, n)`` rotates a 42-bit value left by ``n mod 42``
bits, so bit ``i`` of the result is bit ``(i - n) mod 42`` of ``v``, and
``^`` is exclusive OR. The tweak spread ``TS`` and the high key word ``KH`` are
42-bit values formed by concatenation, most significant part first::

   TS = { T[1:0], T, T, T, T, T }
   KH = { K[63:42], K[63:44] }

The round key of round ``r`` (0 to 5) is::

   RK[r] = rotl(K[41:0], 7*r) ^ rotl(KH, 13*r) ^ rotl(TS, 5*r) ^ RC[r]   (r even)
   RK[r] = rotl(K[41:0], 7*r) ^ rotl(TS, 5*r) ^ RC[r]                    (r odd)

with the round constants below. ``KH`` enters rounds 0, 2 and 4 only.

=====  ================
Round  RC (hexadecimal)
=====  ================
0      2B7E151628A
1      0ED2A6ABF71
2      158809CF4F3
3      243F6A8885A
4      308D313198A
5      2E0370734A4
=====  ================

Starting from ``Y = X``, each round ``r`` from 0 to 5 computes::

   Y = Y ^ RK[r]
   Y = S(Y)
   Y = Y ^ rotl(Y, 7) ^ rotl(Y, 19)

``S`` replaces each 3-bit group ``Y[3j+2:3j]`` (``j`` from 0 to 13) by the
value of the table below. The output is ``Y`` after round 5. Rounds 0 to 2
form the first pipeline stage and rounds 3 to 5 the second.

=====  =  =  =  =  =  =  =  =
In     0  1  2  3  4  5  6  7
Out    1  0  3  4  2  6  7  5
=====  =  =  =  =  =  =  =  =

The set index of line address ``A`` for domain ``D`` in skew ``s`` is
``P(K_s, D, A)[SET_W-1:0]``, where ``K_0`` and ``K_1`` are the active skew keys.

The part of the six round keys that depends on the key is a linear map of
the 64 key bits over GF(2) with rank 64, so two different keys never give the
same six round keys. In a schedule that adds ``KH`` in every round, keys that
differ by ``0x5555555555555555``, ``0xAAAAAAAAAAAAAAAA`` or
``0xFFFFFFFFFFFFFFFF`` would give the same round keys, because their low and
high words cancel in every round.

5.2 Generator
-------------

The generator output number ``n`` (from 0) is ``G[n] = P(K_g, 0, n)``, with
``K_g`` the active generator key and ``n`` a 42-bit counter. The counter is
zero after reset and after every key swap. Only the events below consume
outputs, one each and in this order for one request:

1. each relocation attempt that has a candidate (section 5.7);
2. an install, whose output gives the tie-break bit and the first victim
   draw;
3. each victim redraw after a locked draw;
4. the conflict choice, when relocation is off or has failed and a candidate
   exists (section 5.7).

An install that follows a successful relocation does not use its tie-break
bit. A conflict choice replaces the install's output, so one request consumes
either items 1 to 3 or items 1 and 4. No other event, and no request that
does not install, consumes an output. A decision that waits for a write-back
entry (section 8.5) consumes nothing, and the request's outputs are consumed
when it is decided again. A serialized test can therefore
predict every placement, relocation and victim.

5.3 Install location
--------------------

A request that misses and may install (section 5.6) counts the invalid usable
ways of its two indexed sets. Usable ways are ways 0 to ``USABLE_WAYS - 1``. A
way is invalid when its tag is not valid and no older install has claimed it.
A valid tag whose data entry is being evicted is counted as neither valid nor
invalid. The skew with more invalid usable ways is chosen. On a tie the
random mode takes skew ``G[0]`` (bit 0 of the install's first output), and the
skew-1 mode takes skew 1. When both sets have no invalid usable way the
install is a conflict.

Each skew also gives the install a start way. For line address ``A`` and
domain ``D`` in skew ``s`` it is::

   R     = P(K_s, D, A)[SET_W+7:SET_W]
   start = (R * USABLE_WAYS) >> 8          (0 to USABLE_WAYS - 1)

which comes from the same output of the index function as the set. The tag is
written into the first invalid usable way of the chosen set that is numbered
at or above its start way. When there is none, it is written into the
lowest-numbered invalid usable way of the set.

Lookups match all ``WAYS`` ways whatever ``USABLE_WAYS`` is, so lines in ways
above the usable count keep hitting until they are removed.

5.4 Victim draw
---------------

A draw from output ``G`` for partition ``p`` with region bitmap ``B`` (``n``
regions set, ``n`` from 1 to 16) picks::

   k      = (G[16:1] * n) >> 16          (0 to n-1)
   region = index of the k-th set bit of B, counted from bit 0 and from k = 0
   offset = G[16+OFFSET_W:17]
   entry  = region * 2^OFFSET_W + offset

At the formal size ``OFFSET_W`` is zero and the entry is the region. The drawn
entry is locked when an active miss entry holds it (section 5.5). A locked draw
is redrawn from the next output. After four locked draws in a row the request
is served uncached. The drawn entry's current line, if any, is evicted and
written back when dirty.

5.5 Held entries
----------------

A miss entry (section 8.2) that installs holds the data entry it drew until
it retires. A Read or
partial Write primary retires after its memory read and its waiters have
completed. A full-line Write or Stash retires once its data is written. A
Clean-Invalidate holds the entry of the line it removes until its response.

5.6 When a request does not install
-----------------------------------

The table below lists the cases in which a miss is served uncached.

===========================================  ===========================
Case                                         Generator outputs consumed
===========================================  ===========================
The partition's region bitmap is empty       none
Conflict with no conflict candidate          one per relocation attempt
Four locked draws in a row                   four, after any relocation
===========================================  ===========================

A Clean-Invalidate never installs.

5.7 Conflicts
-------------

An install whose two indexed sets have no invalid usable way is a conflict.
Two kinds of candidate tags are drawn from in a conflict. Both are valid, not
busy (section 5.3) and in a usable way of one of the two sets, and they are
numbered from 0 in the order skew 0 way 0 to way ``USABLE_WAYS - 1``, then
skew 1 in the same order. A conflict candidate must also hold an entry in the
installing partition's regions that no miss entry holds (section 5.5). A
relocation candidate has no further condition. A pick from ``n`` candidates
with output ``G`` takes candidate ``(G[16:1] * n) >> 16``.

With ``RELOC_ATTEMPTS`` above zero, the slice makes up to that many
relocation attempts. Each attempt with at least one relocation candidate
consumes one output and picks a candidate tag in skew ``s``. The tag's set in
skew ``1 - s`` is computed from the tag's own address and domain under the
active key of that skew. When that set has an invalid usable way (the same
definition as in section 5.3), the tag moves to its lowest such way, its data
entry's reverse pointer follows it, and the relocation succeeds. The request
then installs into the way that the tag left, as an ordinary install with its
own output and victim draw (section 5.4). An attempt whose set has no invalid
usable way fails, and the next attempt may pick the same tag again. When no
relocation candidate exists, the remaining attempts are skipped without
consuming outputs. A relocated line keeps its entry, data and dirty state and
still hits at its new place, including a line whose fill is in flight.

When relocation is off or every attempt has failed, the request makes a
conflict choice. With at least one conflict candidate, one output is consumed
and the request takes the picked tag's way and data entry. The line held
there is evicted and written back when dirty, the new tag is written in its
place with the same entry, and no other entry is evicted. With no conflict
candidate, the request is served uncached (section 3.6) and consumes nothing
further.
A choice whose region leaves the partition before the request is decided is
made again from the candidates that remain, with the output it has already
consumed. With no candidate left, the request is served uncached and that
output stays consumed.

A conflict choice counts in ``CNT_INSTALLS``. A conflict that ends in a
conflict choice or an uncached service is a conflict event. It increments ``CNT_CONFLICTS`` and the installing domain's
``CNT_DOMAIN_CONFLICTS``. A conflict resolved by relocation is not a conflict
event. Each attempt that consumes an output increments ``CNT_RELOC_ATTEMPTS`` and each successful one
``CNT_RELOC_SUCCESS``. ``CNT_EVICTIONS`` counts valid lines evicted by victim
draws and by conflict choices.

Operations decided after a conflict see its tag moves and writes as if they
had completed before their own lookup. ``MODE`` fields written while requests
are in flight take effect from the first decision step after the write's
access phase, so a request whose decision spans the write can use the old
fields in some steps and the new ones in others.

6. Reset, Clear and Keys
========================

6.1 Reset
---------

``i_rst_n`` resets all control state of the slice. Requests in flight are
dropped without response, and AXI transfers in flight are abandoned. The AXI
slave and the upstream partner must be reset with the slice. RAM contents are
not reset.

During reset (while ``i_rst_n`` is low) ``o_req_ready``, ``o_rsp_valid``,
``o_axi_awvalid``, ``o_axi_wvalid``, ``o_axi_arvalid``, ``o_axi_bready``,
``o_axi_rready``, ``o_apb_pready`` and ``o_irq`` are low.

6.2 RAM clear
-------------

After reset the slice clears the valid bits of every tag and data entry and
the per-domain conflict counters. The clear takes ``SETS + 8`` cycles or
fewer, and ``STATUS.CLEAR_DONE`` is set when it ends. APB accesses are served from the first cycle after reset.

6.3 Keys
--------

The slice holds an active and a shadow key set. Each set has three 64-bit keys
(skew 0, skew 1 and generator). Active keys are zero after reset, and the
shadow set is empty. Software writes the six shadow words and then writes
``KEY_COMMIT``. When no key set is active, the commit makes the shadow set
active and clears the generator counter, and ``o_req_ready`` can rise within
four cycles of the commit's access phase, and ``STATUS.SHADOW_COMMITTED``
stays clear. Otherwise the commit sets ``STATUS.SHADOW_COMMITTED`` and the
committed set waits for a key refresh (section 6.4). A write to a shadow key
word clears ``STATUS.SHADOW_COMMITTED``.

The slice accepts no request before the RAM clear has ended and a key set is
active, so it never serves a request under the reset keys.

6.4 Key refresh
---------------

A key refresh is requested by a write of ``COMMAND.REFRESH``, or when
``CONFLICT_THRESHOLD`` is not zero and ``CNT_CONFLICTS`` reaches it. A request
made before ``STATUS.CLEAR_DONE`` is set is held until it is. A request made
while a refresh is requested or running adds nothing. ``STATUS.REFRESH_BUSY``
is set from the request until the refresh ends.

While ``STATUS.SHADOW_COMMITTED`` is clear, the refresh waits and sets
``IRQ_STATUS.KEY_REQUEST``. A threshold written at or below the current
``CNT_CONFLICTS`` requests a refresh as well. Once a set is committed, the refresh runs these
steps in order:

1. Admission of new requests stops. Requests keep being accepted into the
   pool while it has room, and they wait in their queues. Replays and the
   walker's operations are still admitted within their partitions' turns.
2. Every admitted request is decided, and every miss entry retires,
   including the replays of its waiters and of requests that waited for a
   write-back entry.
3. The region walker cleans and invalidates every valid entry of all 16
   regions (section 8.4), with ``STATUS.WALK_BUSY`` set.
4. The write-back buffer empties, every write having its B response.
5. The committed set becomes active, ``STATUS.SHADOW_COMMITTED`` is cleared,
   (a shadow word written after the commit makes the refresh wait here for a
   new commit, with ``IRQ_STATUS.KEY_REQUEST`` set again),
   the generator counter is cleared and ``CNT_CONFLICTS`` is cleared.
6. ``CNT_REFRESHES`` is incremented, ``STATUS.REFRESH_BUSY`` is cleared and
   admission resumes.

After a refresh no line is valid, so every placement follows the new keys and
the generator restarts from output 0. A write-back error during step 3 or 4
is reported as in section 9 and does not stop the refresh.

7. Registers
============

All registers are 32 bits wide. Reads of write-only fields return zero, and
write data outside the defined fields is ignored.
Accesses to addresses not in the map return PSLVERR, and writes to read-only
registers return PSLVERR. A write with an illegal value returns PSLVERR and
changes nothing. The table below gives the map.

==========  ========================  ======  =============================================
Address     Name                      Access  Description
==========  ========================  ======  =============================================
0x0000      ID                        RO      0x44424C01
0x0004      CONFIG                    RO      Build geometry
0x0008      MODE                      RW      Usable ways, relocation, tie-break
0x000C      CONFLICT_THRESHOLD        RW      Conflict events that start a refresh
0x0010      STATUS                    RO      Clear, key and engine state
0x0014      COMMAND                   WO      Refresh command
0x0018      IRQ_STATUS                RW1C    Interrupt causes
0x001C      IRQ_ENABLE                RW      Interrupt enables
0x0020      ERR_ADDR_LO               RO      Write error line address, bits 31:0
0x0024      ERR_ADDR_HI               RO      Write error line address, bits 41:32
0x0040      KEY_SKEW0_LO              WO      Shadow key of skew 0, bits 31:0
0x0044      KEY_SKEW0_HI              WO      Shadow key of skew 0, bits 63:32
0x0048      KEY_SKEW1_LO              WO      Shadow key of skew 1, bits 31:0
0x004C      KEY_SKEW1_HI              WO      Shadow key of skew 1, bits 63:32
0x0050      KEY_GEN_LO                WO      Shadow generator key, bits 31:0
0x0054      KEY_GEN_HI                WO      Shadow generator key, bits 63:32
0x0058      KEY_COMMIT                WO      Bit 0 commits the shadow set
0x0100+16p  PART_REGIONS[p]           RW      Region bitmap of partition p
0x0104+16p  PART_WEIGHT[p]            RW      Arbitration weight of partition p
0x0108+16p  PART_MIN[p]               RW      Minimum trackers of partition p
0x010C+16p  PART_MAX[p]               RW      Maximum trackers of partition p
0x0400+4d   DOMAIN_PART[d]            RW      Partition of domain d
0x0800      CNT_HITS                  RO      Hits
0x0804      CNT_MISSES                RO      Misses
0x0808      CNT_INSTALLS              RO      Installs
0x080C      CNT_EVICTIONS             RO      Global evictions of valid lines
0x0810      CNT_WRITEBACKS            RO      Write-backs of dirty lines
0x0814      CNT_RELOC_ATTEMPTS        RO      Relocation attempts
0x0818      CNT_RELOC_SUCCESS         RO      Successful relocations
0x081C      CNT_CONFLICTS             RO      Conflict events since the last key swap
0x0820      CNT_UNCACHED              RO      Requests served uncached
0x0824      CNT_REFRESHES             RO      Key refreshes
0x0828      CNT_MEM_ERRORS            RO      Read bursts and write responses with an error
0x082C      CNT_STASHES               RO      Stash requests decided
0x0C00+4d   CNT_DOMAIN_CONFLICTS[d]   RO      Conflict events of domain d
==========  ========================  ======  =============================================

Counters are 32 bits, wrap at 2^32 and reset to zero. A request is counted
once, at its first decision, as a hit or a miss. A request that waits behind
an older request to its address (a miss, a Clean-Invalidate hit or a request
waiting for a write-back entry, section 8.5) counts as a miss, and its later
replay is not counted again. A malformed request counts in neither, and
``CNT_STASHES`` counts well-formed Stash requests only. ``CNT_INSTALLS``,
``CNT_UNCACHED`` and ``CNT_CONFLICTS`` count every install, uncached service
and conflict, including those of a waiter that misses on replay.
``CNT_CONFLICTS`` is cleared by a key swap. ``CNT_DOMAIN_CONFLICTS[d]``
counts the conflict events of installs by domain ``d`` since reset and is
cleared by the RAM clear. A read of it takes up to four wait states.

7.1 Field definitions
---------------------

The table below gives the fields of the registers that have more than one.

==================  =====  ================  ========  ============================================
Register            Bits   Field             Reset     Description
==================  =====  ================  ========  ============================================
CONFIG              4:0    SETS_LOG2         build     Base-2 logarithm of sets per skew
CONFIG              11:8   WAYS              build     Ways per skew
CONFIG              20:16  ENTRIES_LOG2      build     Base-2 logarithm of data entries
CONFIG              31:24  TRACKERS          build     Trackers
MODE                3:0    USABLE_WAYS       WAYS      Legal from min(8, WAYS) to WAYS
MODE                5:4    RELOC_ATTEMPTS    0         0 disables relocation, up to 3
MODE                8      TIE_SKEW1         0         1 breaks ties to skew 1, 0 at random
CONFLICT_THRESHOLD  31:0   THRESHOLD         0         Conflict events that start a refresh, 0 off
STATUS              0      CLEAR_DONE        0         RAM clear has ended
STATUS              1      KEYS_VALID        0         A key set is active
STATUS              2      SHADOW_COMMITTED  0         A committed set waits for a refresh
STATUS              3      REFRESH_BUSY      0         Key refresh running
STATUS              4      WALK_BUSY         0         Region walker running
COMMAND             0      REFRESH           0         Starts a key refresh
IRQ_STATUS/ENABLE   0      MEM_READ_ERR      0         A memory read returned an error
IRQ_STATUS/ENABLE   1      MEM_WRITE_ERR     0         A memory write returned an error
IRQ_STATUS/ENABLE   2      MALFORMED         0         A malformed request was received
IRQ_STATUS/ENABLE   3      KEY_REQUEST       0         A refresh waits for a committed key set
PART_REGIONS[p]     15:0   REGIONS           note 1    Regions owned by partition p
PART_WEIGHT[p]      3:0    WEIGHT            1         Grants per round, 1 to 15
PART_MIN[p]         5:0    MIN               0         Trackers and miss entries reserved, section 8.2
PART_MAX[p]         5:0    MAX               TRACKERS  Trackers partition p may hold, 1 to TRACKERS, section 8.2
DOMAIN_PART[d]      3:0    PARTITION         0         Partition of domain d
==================  =====  ================  ========  ============================================

Note 1: partition 0 resets to all 16 regions and the others to none.

The following writes are illegal and return PSLVERR:

* ``USABLE_WAYS`` outside its legal range;
* a region bitmap that overlaps another partition's bitmap;
* a weight of zero, a maximum of zero or above ``TRACKERS``, a minimum
  above the partition's maximum, or a maximum below the partition's minimum;
* a minimum that makes the sum of all minimums exceed ``TRACKERS - 1``;
* a ``COMMAND`` write with a bit other than bit 0 set.

``ERR_ADDR_LO`` and ``ERR_ADDR_HI`` capture the line address of the first
AXI write error (write-back or uncached write) after
``IRQ_STATUS.MEM_WRITE_ERR`` was last clear, and reset to zero.

8. Admission
============

8.1 Partition queues
--------------------

Every accepted request takes a pool slot and joins the queue of its domain's
partition, as ``DOMAIN_PART`` gives it when the first beat is accepted.
Admission grants one request a cycle by weighted round-robin over the
partitions whose queue head may be admitted. In each round a partition
receives up to ``WEIGHT`` grants. Within a partition's grant, its replays
(section 8.2) and the walker's operations charged to it (section 8.4) are
taken ahead of its new requests. Each takes one of the partition's grants, so
one partition's replays never take another partition's share. A partition
admits at most one replay every two cycles.

The search of each round starts after the partition last granted a miss
entry that no minimum reserves, and a grant that takes a miss entry reserved
by its partition's minimum does not move it. While every miss entry is in use, the
queue head of partition ``p`` is therefore admitted within
``PARTITIONS`` plus the sum of ``WEIGHT[q]`` over the other partitions of
unreserved grants, provided ``p`` is below its maximum, is not paused by a
region walk, waits for no older request to its line and has response room.

A queue head waits while an older request to the same line address has not
yet been admitted, so a domain moved to another partition never overtakes its
own older requests.

8.2 Miss entries and trackers
-----------------------------

Every admitted request takes a miss entry. A hit gives it back at its
decision. A miss keeps it while the request is served and while later
requests to its line address wait behind it, and every later request to that
address joins it, whatever its domain. A request that joins a miss entry
gives its own back at its decision. Waiting requests replay in request
order once the request ahead of them has been answered. Partition ``p`` holds
``E[p]`` miss entries. It may take one while
``E[p] < MAX[p] + MISS_ENTRIES - TRACKERS`` and either ``E[p] < MIN[p]`` or
the free miss entries exceed the sum over all partitions of
``max(MIN[q] - E[q], 0)``. A miss entry freed in cycle ``t`` can be taken by
an admission in cycle ``t + 2``. A change of a minimum takes effect for the
shared miss entries within three cycles of the write's access phase.

A miss entry that reads memory (an installing or uncached Read, and a partial
Write or Stash that misses) binds a tracker when its AR is issued and frees
it with the last R beat, and the tracker index is the ARID. Full-line Writes
and Stashes, uncached Writes and Stashes, and Clean-Invalidates take no
tracker. Partition ``p`` holds ``T[p]`` trackers. A read of ``p`` may take a
tracker while ``T[p] < MAX[p]`` and either ``T[p] < MIN[p]`` or the free
trackers exceed the sum over all partitions of ``max(MIN[q] - T[q], 0)``.
A freed tracker goes to the read, among those the rule allows, whose request
was decided first. Because the minimums sum to at most ``TRACKERS - 1``, one
shared tracker and one shared miss entry always remain.

The response of an installing or uncached Read, and its MEM_ERR after a
read error, is built from the R beats and not from the data store. Its AR
therefore also waits until the responses of the hits, malformed requests and
error replays decided before it, and every answer that a miss entry gave to
the data store before its decision, have been placed in the response buffer.
The wait ends within 41 cycles of the decision, plus one cycle for each R
beat taken in that time. A read that may take a tracker, whose memory
order allows it (section 4.2) and that waits for no such response presents
its AR within two cycles of its decision.

8.3 Response room
-----------------

Each admitted request reserves room for all its response beats and keeps it
until its last beat leaves the port. The slice holds ``2 * MISS_ENTRIES + 16``
beats of room. A request waits in its queue while its room is not available,
so a slow response port stalls admission but never a request in flight.

8.4 Region reassignment
-----------------------

A write of ``PART_REGIONS[p]`` that clears a set bit removes that region from
partition ``p``. From the cycle after the write's access phase, no victim draw
or conflict choice of ``p`` uses the region. The region is then walked:

1. Admission of new requests of ``p`` pauses until no miss entry that
   installs into the region is still waiting for its line, that is, until
   every such Read or partial Write has received its last R beat (or released
   the entry after a read error) and every such full-line Write or Stash has
   been written. A miss entry whose line is in place does not hold the pause
   while its waiters replay, and neither does a Clean-Invalidate.
2. For every valid entry of the region, in ascending entry order, the walker
   reads the line's address and domain from its tag and issues a
   Clean-Invalidate of that line and domain. Admission of ``p`` resumes when
   this step starts. A walker Clean-Invalidate of a line that has an active
   miss entry joins that entry like any request (section 8.2) and completes
   after the requests ahead of it.
3. The walk ends when every Clean-Invalidate it issued has completed.

The walk of a region starts one cycle after the write's access phase, or one
cycle after the walk before it ends. Its partition is not paused while the
region waits for another walk. Every install that holds the pause was decided
before the removal, so the pause ends within::

   D = (WBB_ENTRIES + min(255, ENTRIES)) * (T_w + 16) + MISS_ENTRIES * (T_r + 2) + 32

cycles of the start of the walk, whatever other partitions send, provided
memory answers every read and write. ``T_r`` and ``T_w`` are the round trips
of section 10, here both counted from the cycle in which the slice presents
the AR or AW. The first term covers the write-backs of the line that the
install's read waits for: those in the write-back buffer at its decision, and
one for each other domain's copy of the line, because a copy evicted while the
read waits is written back first and every request to the line joins the
install's miss entry, so no new copy is made. The second term covers the
reads ahead of it for a tracker and its own read. With ``T_r`` = 61 and
``T_w`` = 65, ``D`` is 24,503 cycles at full size and 128 KB, and 1,868 at the
formal size.

The walker's Clean-Invalidates act exactly as section 3.5 states, writing a
dirty line back, but they are never answered on the response port. They are
counted as requests (``CNT_HITS`` or ``CNT_MISSES``, and ``CNT_WRITEBACKS``
for a dirty line). They take one of the pool slots kept for the walker and
enter ahead of their partition's new requests, as replays do. Each takes one
miss entry of the partition its domain maps to, under no maximum, and only
while the free miss entries exceed the sum of every partition's unused
minimum (section 8.2).
While it waits for that credit, only partitions below their minimum are
granted. A line of the
region that a request hits before the walker reaches it hits normally. When
the walk ends, no entry of the region is valid unless a request installed
there after the region was given to another partition.

A walker Clean-Invalidate waiting behind a request or walker operation whose
memory read or write fails is not failed with it. When its turn comes it is
decided like a new Clean-Invalidate of its line and domain, cleaning and
invalidating that domain's copy. It is not counted again as a request, but a
write-back it makes is counted in ``CNT_WRITEBACKS``. It keeps the miss entry
it joined, which stays charged to that entry's partition, and takes no new
one. The requests waiting behind it are still answered MEM_ERR as section 9
gives. Such a Clean-Invalidate adds its own write-back, a wait for a
write-back entry and one write round trip, to the wait of the requests behind
it, and at most four of them (one at the formal size) wait on one address.

Regions removed while a walk runs wait and are walked after it, in ascending
region order. ``STATUS.WALK_BUSY`` is set while a region waits or is walked.
A write that adds a region owned by another partition, or one waiting or being
walked, returns PSLVERR and changes nothing. A region that is neither owned
nor walked is free and may be added to any partition. A walk that a refresh
starts covers all 16 regions, owned or not (section 6.4).

Regions are walked only after ``STATUS.CLEAR_DONE`` is set. A region removed
before that is walked after it.

8.5 Write-back entries
----------------------

The write-back buffer holds ``WBB_ENTRIES`` entries, and every AXI write comes
from one of them. A decision that can queue a write reserves an entry first:
an install (a conflict choice included) before its victim draw, a
Clean-Invalidate hit, an uncached Write or Stash, and a walker operation
that hits. An entry that turns out not to be needed, for a clean victim or a
clean line, is given back. A reserved entry is taken by the write it was
reserved for and is never refused.

When no entry is free, the request keeps its miss entry and waits without
being decided further. That decision consumes no generator output, writes no
tag or metadata and queues no write, and the request is counted only once
(section 7). A freed entry goes to a waiting walker operation first and
otherwise to the waiting request that was decided first. That request then
replays within its partition's turns with the entry reserved and is decided
again. Requests to its line address that arrive meanwhile wait behind it as
section 8.2 gives. A full buffer therefore delays only the requests that need
an entry, and never the decisions of others.

A request that waits for an entry gets one within
``(1 + floor(N / WBB_ENTRIES)) * (T_w + 16)`` cycles of its decision, where
``N`` counts the requests decided before it that also wait and the walker
operations handed an entry before it, and ``T_w`` is the write round trip of
section 10, provided memory answers every write. At most ``MISS_ENTRIES``
requests and four walker operations (one at the formal size) wait at once.
The hand-off itself is not seen
at the ports, and the request's replay is granted admission at most five
cycles after it (section 10).

A Read miss of a partition without regions needs no entry and never waits.
Once a decision has started a relocation, a conflict choice or a victim draw
it no longer waits, and the slice keeps one free entry back from hand-offs
for it. A Read that ends uncached after its draws reserves no entry.

9. Errors
=========

The table below gives the outcome of each error.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Outcome
   * - Error response on a memory read
     - The line is not installed. The request and every request waiting
       behind it on the address are answered MEM_ERR in order, except a
       malformed request among them, which is answered REQ_ERR in its place.
       MEM_READ_ERR is raised.
   * - Error response on a write-back
     - Counted, MEM_WRITE_ERR raised and the address captured. Every request
       waiting for that write is answered MEM_ERR. A miss that has installed
       its line and waits for that write before it reads memory is failed as
       on a read error: its line is not installed, its tag and data entry are
       released, and it and its waiters are answered MEM_ERR.
   * - Error response on an uncached write
     - Counted, MEM_WRITE_ERR raised and the address captured. The request
       and every request waiting behind it on the address are answered
       MEM_ERR.
   * - Malformed request
     - Answered REQ_ERR, MALFORMED raised.
   * - Illegal APB access
     - PSLVERR, no state change.

A request waits behind a failed memory access when it joins the address's
miss entry (section 8.2) before that entry is given back, including after
the error response has arrived. Every such request is answered as the table
gives, a walker Clean-Invalidate excepted (section 8.4), and is not looked
up, so it changes no cache state. A Write answered this way merges nothing,
and a Clean-Invalidate answered MEM_ERR leaves its domain's copy as it was.

10. Latency and Throughput
==========================

An unloaded Read hit returns its first response beat 10 cycles after its
request beat is accepted. The response port carries one beat a cycle. The
slice accepts one request beat a cycle and decides one request a cycle.

A stream of Read misses is carried at the rate of the response port, 0.5 lines
per cycle, while memory returns the first R beat of each read 60 cycles
(150 ns) after its AR handshake. At the 128 KB size the rate falls with the
partition's size, to no less than 0.45 lines per cycle for a partition of one
region (128 entries), because its miss entries hold up to a third of the
region's entries and each locked draw is redrawn (section 5.4).

The read round trip ``T_r`` is counted from the AR handshake to the handshake
of the last R beat. It is 61 cycles when the first beat follows the AR
handshake by 60.

When every install evicts a dirty line, each miss needs one of the
``WBB_ENTRIES`` write-back entries until the write of its victim is answered.
The write round trip ``T_w`` is counted from the AW handshake to the B
handshake. With the buffer full, an entry is handed at its B response to the
oldest waiting miss, which replays through admission and its decision before
its victim's beats are copied in, so an entry is held for at most 16 cycles
beyond ``T_w``: one to hand it over, up to four to re-enter admission, five
through the index, tag read, compare and decision stages, two for the
victim's metadata, two to copy the beats, one to present the AW and one to
free the entry after the B. The all-dirty stream is therefore carried at
``WBB_ENTRIES / (T_w + 16)`` lines per cycle or more. With a write latency of
60 cycles, counted by the memory from the last W beat, the B handshake
follows the AW handshake by 65 cycles, and the rate is 16 / 81 = 0.198 lines
per cycle.

The table below gives the figures. Stream rates are counted in steady state,
from the 100th response to the 100th before the last.

=========================  ===================================  ====================
Figure                     Condition                            Value
=========================  ===================================  ====================
Read-hit latency           Unloaded                             10 cycles
Read-miss stream           60 cycles from AR to first R beat    0.5 lines per cycle
All-dirty miss stream      ``T_w`` = 65 cycles                  0.198 lines per cycle
=========================  ===================================  ====================

