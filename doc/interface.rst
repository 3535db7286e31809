=======================================
Meadowlands-L1D interface specification
=======================================

Meadowlands-L1D is a 48 KB, 12-way set-associative data cache with 64-byte
lines, kept coherent with MESI. The core reaches it through three load ports,
each with its own TLB port, and two store ports. The next level is a home node
behind a four-channel coherent link. Registers sit on APB4. This document gives
everything that can be seen at the ports of ``mdl_l1d``. A reference model and
its tests are written from it alone. Types and widths are those of the package
``mdl_pkg``, and the register offsets are also given in the C header
``include/mdl_l1d_regs.h``.

Parameters and figures
======================

============================  =========================  ========================================
Item                          Value                      Notes
============================  =========================  ========================================
Capacity                      48 KB                      64 sets, 12 ways, 64-byte lines
Physical address              48 bits                    36-bit tag, 6-bit set index, 6-bit offset
``NUM_SETS``                  64                         2 and 8 for proofs, layout and their tests
``MSHR_ENTRIES``              16                         8 to 24
``RQ_ENTRIES``                32                         16 to 32 (retry queue)
``PFQ_ENTRIES``               16                         8 to 16 (prefetch queue)
``PF_DELTA_ENTRIES``          128                        64, 128 or 256 (delta table)
Transaction IDs               64                         56 to 63 are write-back IDs
Write-back buffer             8 lines
Fill buffer                   8 lines
Snoop queue                   8 entries                  granted to the home node as credits
Clock                         ``clk_i``, 400 MHz         one clock for every port, APB included
Reset                         ``rst_ni``                 active low, asynchronous assertion
============================  =========================  ========================================

A *line address* is the physical address without its low six bits
(``line_t``, 42 bits). The set index is bits 11:6 of the physical address and
lies inside the 4 KB page offset, so the index is known before translation.
Below 64 sets only the low bits of the index are used, and the tag holds
bits 47:12 only, so addresses must keep the unused index bits zero there, or
two lines share one copy. The prefetchers do not keep to this rule, because
their lines only stay inside the trigger's 4 KB page. A build below 64 sets
is therefore run with the prefetcher off, or takes prefetch traffic only from
streams that stay in one page and walk down its lines with the unused bits
zero (at 8 sets, the low eight lines), each from one load port and with the
stride engine alone.

Cycle numbering
---------------

Cycle *t* is the cycle in which a transfer happens, that is, the clock cycle at
whose end (rising edge) both valid and ready are high. "In cycle t+5" means that
the response is driven during the fifth cycle after *t* and is sampled at the
end of it.

Handshakes
----------

Every channel with a ready follows the same rules. A transfer happens in a
cycle where valid and ready are both high. Once asserted, valid stays high and
the payload stays unchanged until the transfer. The ready outputs of the cache
are computed from registered state and never wait for valid. A load port's
ready is also low in a forced prefetch cycle (see Prefetcher). Channels without a ready (load and store responses, the
line release, credits, TLB requests and answers) are taken in the cycle they
are valid.

Encodings
---------

The enumerations of the ports have these codes. The ``amo`` codes are given
with the atomic operations.

==============  ==========================================================================
Type            Codes
==============  ==========================================================================
``size_e``      0 B, 1 H, 2 W, 3 D
``status_e``    0 DONE, 1 RETRY, 2 ERROR, 3 TLB_MISS, 4 TLB_FAULT
``st_op_e``     0 STORE, 1 RFO, 2 AMO, 3 LR, 4 SC, 5 CBO_CLEAN, 6 CBO_FLUSH, 7 CBO_INVAL,
                8 CBO_ZERO
``req_op_e``    0 READ_SHARED, 1 READ_UNIQUE, 2 READ_L2, 3 WRITE_BACK, 4 WRITE_CLEAN,
                5 CLEAN_SHARED, 6 CLEAN_INV, 7 MAKE_INV
``rsp_op_e``    0 DATA, 1 WB_ACK, 2 CMO_ACK, 3 L2_ACK
``snp_op_e``    0 SNP_SHARED, 1 SNP_UNIQUE
==============  ==========================================================================

Load ports
==========

There are three load ports, indexed 0 to 2. Each port feeds its own load lane.

==========================  ====  ================  =====================================================
Signal                      Dir   Type              Meaning
==========================  ====  ================  =====================================================
``ld_req_valid_i[p]``       in    1                 load request valid
``ld_req_ready_o[p]``       out   1                 port can take a load this cycle
``ld_req_i[p].tag``         in    8                 returned unchanged with the response
``ld_req_i[p].vaddr``       in    48                virtual byte address
``ld_req_i[p].size``        in    ``size_e``        B, H, W or D (1, 2, 4, 8 bytes)
``ld_req_i[p].sign``        in    1                 sign-extend the result
``ld_req_i[p].pc``          in    16                load PC bits, used by the prefetcher
``ld_resp_valid_o[p]``      out   1                 response valid (no ready)
``ld_resp_o[p].tag``        out   8                 tag of the load answered
``ld_resp_o[p].status``     out   ``status_e``      outcome, below
``ld_resp_o[p].data``       out   64                loaded value when status is DONE
``tlb_req_valid_o[p]``      out   1                 translation request
``tlb_req_o[p].vpn``        out   36                ``vaddr[47:12]`` of the load
``tlb_resp_i[p].hit``       in    1                 translation found
``tlb_resp_i[p].fault``     in    1                 access not permitted
``tlb_resp_i[p].ppn``       in    36                physical page number
==========================  ====  ================  =====================================================

A load must not cross an aligned 8-byte boundary. The core splits misaligned
accesses. The value is taken from the aligned word at byte offset
``vaddr[2:0]``, little-endian, and placed at the low end of ``data``. It is
zero-extended, or sign-extended when ``sign`` is set.

Every accepted load gets exactly one response, on its own port. At most one
response appears on a port per cycle. Responses of different loads come in any
order and are matched by ``tag``. The cache neither checks nor needs tags to be
unique, but a testbench will want them unique per port among loads in flight.

The TLB port
------------

The cache asserts ``tlb_req_valid_o[p]``, with the load's page number, exactly
in the cycle a core load is accepted on port *p*, and in no other cycle.
Replayed loads, fill returns and prefetches carry their physical address and
never ask. The TLB answers every request in the next cycle on
``tlb_resp_i[p]``, with no valid and no back-pressure, so the testbench TLB
answers from a register of the request. The physical address is
``{ppn, vaddr[11:0]}``. When ``fault`` is set the load is answered TLB_FAULT.
Otherwise, when ``hit`` is clear, it is answered TLB_MISS. Neither touches the
cache.

Load timing and status
----------------------

A load accepted in cycle *t* that hits is answered DONE in cycle t+5. A hit
whose word has a single-bit error is corrected and answered in t+6. The t+5 and
t+6 figures hold for a load that meets no conflict. A load that loses its data
bank to another access, or meets one of the replay conditions of the
architecture (a tag write to its set, a fill in progress for its line, a full
miss slot), is answered later. Loads that miss are answered when their line
arrives.

A load that loses its data bank replays, each replay taking at most four
cycles. After four replays the load is *aged*. For its bank an aged load goes
before the line mover and the loads that are not aged, and aged loads of one
bank take turns. Store writes, scrub writes and partial-store reads of the
bank still go first. A load that loses its bank only to other loads and to the
line mover, and meets no other aged load of its bank, is therefore answered
DONE by t+21 (t+5 and four replays of four cycles). Store, scrub and
partial-store traffic to the bank can hold an aged load longer, and no bound is
given for it.

================  ======================================================================
Status            Given when
================  ======================================================================
DONE              the value is valid (hit, or returned from the line's fill)
RETRY             the load missed and needed the retry queue, which was full. The load
                  had no effect and the core must send it again.
ERROR             the word is uncorrectable or carries poison, or the home node answered
                  the line's request with an error. ``data`` is not defined.
TLB_MISS          ``tlb_resp_i.hit`` was clear (and ``fault`` clear)
TLB_FAULT         ``tlb_resp_i.fault`` was set
================  ======================================================================

RETRY, TLB_MISS and TLB_FAULT are given in the S5 slot of the pass that found
them, that is, in t+5 unless the load replayed first. A load is never answered
RETRY for ordering reasons.

Store ports
===========

There are two store ports. Stores arrive from the core's store buffer at commit,
already translated. In any one cycle port 0 is older than port 1.

=========================  ====  ================  ========================================================
Signal                     Dir   Type              Meaning
=========================  ====  ================  ========================================================
``st_req_valid_i[p]``      in    1                 request valid
``st_req_ready_o[p]``      out   1                 port can take a request this cycle
``st_req_i[p].tag``        in    8                 returned with the response
``st_req_i[p].op``         in    ``st_op_e``       STORE, RFO, AMO, LR, SC, CBO_CLEAN, CBO_FLUSH,
                                                   CBO_INVAL, CBO_ZERO
``st_req_i[p].amo``        in    ``amo_op_e``      AMO operation (AMO only)
``st_req_i[p].paddr``      in    48                physical byte address
``st_req_i[p].data``       in    64                store data in its byte lanes of the aligned word
``st_req_i[p].mask``       in    8                 byte enables of the aligned word
``st_req_i[p].restart``    in    1                 first resend after a RETRY, below
``st_resp_valid_o[p]``     out   1                 response valid (no ready)
``st_resp_o[p].tag``       out   8                 tag of the request answered
``st_resp_o[p].status``    out   ``status_e``      DONE, RETRY or ERROR
``st_resp_o[p].data``      out   64                AMO and LR: old value. SC: 0 success, 1 failure.
=========================  ====  ================  ========================================================

A STORE writes byte *i* of ``data`` to byte *i* of the aligned word at
``paddr[47:3]`` wherever ``mask[i]`` is set. ``paddr[2:0]`` is ignored and
``mask`` must not be zero. A store with ``mask`` equal to ``8'hFF`` is a full
store. Every accepted request gets exactly one response, on its own port, and
at most one response appears on a port per cycle.

Stores
------

Stores are performed in the order they were accepted (TSO). A store that hits
a line in E or M is performed and answered DONE in t+5. A store that misses, or
finds its line in S, becomes the *pending store miss*. It is performed when its
line arrives with write permission and is then answered DONE, or ERROR if the
home node answered with an error (when that error answers the untracked read of
a store that waits in the retry queue, the store may instead send a new
READ_UNIQUE from an MSHR entry and be performed). At most one pending store
miss exists.

Every store-port answer is given in t+5, except the DONE or ERROR of the
pending store miss, which comes when that miss completes. A store that cannot
be performed in its own pass is answered RETRY and has no effect. The cases are: the pending store miss is outstanding, the store lost
its bank or replayed on a hazard, a partial store found a correctable error in
its word, or its miss needed the retry queue while the queue was full. Order is
kept by the *retry state*:

1. When a store is answered RETRY, the cache enters the retry state.
2. In the retry state every STORE is answered RETRY, except one with
   ``restart`` set, which leaves the retry state and is handled normally.
3. While the pending store miss is outstanding, every STORE is answered RETRY
   (and so the retry state is entered again).
4. ``restart`` has no effect outside the retry state.

The core therefore resends its stores in order, starting from the oldest store
answered RETRY, and sets ``restart`` on that first resend only. When both ports
present a store in one cycle, only port 0 may carry ``restart``. A store whose
first pass is RETRY may also be answered RETRY on its resend, for example while
the pending store miss is still outstanding. A core that waits for the pending
store's DONE before resending avoids such repeats.

Example. Stores A, B and C are sent in three consecutive cycles. A misses and
becomes the pending store miss. B is answered RETRY. A completes and is answered
DONE. C, accepted after A completed, is still answered RETRY, because the cache
is in the retry state. The core resends B with ``restart`` set, then C, and
both hit.

RFO
---

An RFO asks for the line in E ahead of the stores that will need it. It is
answered DONE in t+5 in every case, whatever the retry state, and never changes
a value in memory. It takes no part in store order. It is a prefetch-class
request, so whether it sends anything follows the miss mode (see Miss modes at
the link).

An RFO accepted in cycle *t* that does not find its line writable is decided
in S3 (cycle t+3). The cache decides at most three misses a cycle on its miss
ports, which go to demands first (a load that meets a tag write to its set in
S3 still holds one), then to the RFOs of store ports 0 and 1 in that order,
then to prefetches. An RFO that finds no miss port left in its
cycle sends nothing and is counted in CNT_PF_DROP. An RFO that meets a tag
write to its set, a fill in progress for its line, a tag or state parity error
or a lost way in its set sends nothing and is not counted.

Atomic memory operations
------------------------

An AMO, LR or SC names its word by ``mask``: ``8'h0F`` is the 32-bit word in
bytes 3:0 of the aligned doubleword at ``paddr[47:3]``, ``8'hF0`` the 32-bit
word in bytes 7:4, and ``8'hFF`` the whole doubleword. ``paddr[2:0]`` is
ignored. A 32-bit operand is taken from the same byte lanes of ``data``, and
the other half of the doubleword is left unchanged. The ``amo`` codes are those
of ``amo_op_e``:

=====  ========  ==========================================================
Code   ``amo``   New value (``old`` and ``src`` of the operation's width)
=====  ========  ==========================================================
0      SWAP      ``src``
1      ADD       ``old + src``, wrapping
2      XOR       ``old ^ src``
3      AND       ``old & src``
4      OR        ``old | src``
5      MIN       the smaller, both signed
6      MAX       the larger, both signed
7      MINU      the smaller, both unsigned
8      MAXU      the larger, both unsigned
=====  ========  ==========================================================

An AMO is performed at the cache with the line held in E or M, and the line is
M afterwards. It reads the old value, computes the new one and writes it as one
indivisible step (see The line lock below). It is answered DONE with the old
value in ``data``. A 32-bit old value is sign-extended to 64 bits, whichever
half it came from. For example, an AMO ADD with mask ``8'hF0`` and ``src``
``0x0000_0001_0000_0000`` on the doubleword ``0xFFFF_FFFF_1234_5678`` writes
``0x0000_0000_1234_5678`` and answers ``0xFFFF_FFFF_FFFF_FFFF``.

A mask other than the three above, or an ``amo`` code above 8, makes the
request illegal. An illegal AMO, LR or SC is answered ERROR and changes no
value in memory, but an illegal AMO or LR whose line is not held in E or M
still fetches it first.

An AMO whose line is absent or in S asks for it with READ_UNIQUE through the
MSHR file as a demand, like a STORE miss, under every miss mode (see Miss
modes at the link). It may therefore merge into a live entry, adopt an
untracked read, reclaim a prefetch entry, send an untracked read or wait in the
retry queue, exactly as a STORE would. While its line is fetched, it is the
pending store miss. When the line arrives with write permission, the AMO is
performed and answered. If the home node answers with an error, the AMO is
answered ERROR and nothing is written. When that error answers the untracked
read of an AMO, LR or CBO.ZERO that waits in the retry queue, either outcome
may be seen: the operation is answered ERROR, or it sends a new READ_UNIQUE
from an MSHR entry and is performed. An AMO that needs the retry queue
while it is full is answered RETRY in t+5.

LR and SC
---------

LR reads its word like an AMO that writes nothing. It obtains the line in E or
M (with READ_UNIQUE if needed), answers DONE with the value, sign-extended for
a 32-bit word, and sets the *reservation* on its 64-byte line.

An AMO, LR or CBO.ZERO that fetches its line installs it in M, like a STORE
miss. After an LR that fetched its line and wrote nothing, the line is therefore
dirty, and a snoop (SNP_SHARED or SNP_UNIQUE) or an eviction returns its
unchanged data. An LR that finds its line in E leaves it in E. An LR whose
READ_UNIQUE goes out as an untracked read (the reclaiming mode with a full MSHR
file) waits in the retry queue, and its fill may be installed before the LR
passes again, so the line is then left in E or M.

SC writes ``src`` to its word like an AMO SWAP, but only when it succeeds. It
succeeds when the reservation is set, its line is the SC's line and the line
is held in E or M at the SC's pass. It is then answered DONE with ``data`` 0.
Otherwise it fails, is answered DONE with ``data`` 1, writes nothing and sends
no request. An SC whose held line is taken by a parity error or a lost way
before its pass is answered RETRY instead (see Errors at the ports). The SC's
address within the line and its width need not match the
LR's.

There is one reservation. It is cleared by:

- every LR and every SC that the cache takes (not one answered RETRY in t+5),
  before it is performed, so a new LR moves the reservation and an SC clears
  it whether it succeeds or not,
- a release of the reserved line on ``rel_valid_o``, that is, a snoop that
  invalidates or downgrades it, its eviction, its invalidation after an error,
  and a CBO.FLUSH or CBO.INVAL of it,
- reset.

Stores, AMOs, CBO.CLEAN and CBO.ZERO of the reserved line, loads and snoops
that find the line absent leave the reservation alone.

The line lock
-------------

From the cycle in which an AMO, LR, SC or CBO.ZERO holds its line in E or M
until its new value is written, the line is *locked*. A snoop to a locked line
is accepted on the snoop channel as usual but waits in the snoop queue and is
performed after the lock ends, so its response always shows the state and data
after the operation. Snoops to other lines go on meanwhile. A locked line is
never chosen as a victim. The lock of an operation that finds its line held at
its own pass starts in t+5, and the lock of one that waited for a fill starts
with the pass that installs the line.

The lock of an AMO or successful SC lasts at most 128 cycles, and that of an
LR or CBO.ZERO at most 128 cycles up to its answer. These bounds hold whatever
the other traffic. A snoop that arrives while its line is locked is therefore
answered within 128 cycles plus its own latency, or, after an LR, within the
hold-off below.

LR hold-off. After an LR, the reserved line stays locked against snoops for
LR_HOLDOFF cycles. The hold-off starts in the cycle before the LR's answer is
given, or earlier when the answer waited for the port, and uses the
register's value at its start. A snoop whose line is held off is performed
from the cycle after the hold-off ends. The hold-off lets a
constrained LR/SC loop finish against a competing cache. It ends early when the
next AMO, LR, SC or CBO reaches the sequencer, or when the line is released. An
SC that succeeds in the hold-off continues the lock into its own. With
LR_HOLDOFF at 0 there is no hold-off. Each LR starts a new hold-off, so a core
must not repeat an LR without an SC or another operation between, or it can
keep a snoop waiting for as long as it repeats. Like a locked line, a held-off
line is never chosen as a victim.

Cache-block operations
----------------------

A CBO acts on the 64-byte line of ``paddr``, and ``data`` and ``mask`` are
ignored. CBO.CLEAN, CBO.FLUSH and CBO.INVAL act on the local copy, wait until
no write-back of the line is left in the cache (a WRITE_BACK or WRITE_CLEAN
from this cache is sent and acknowledged first), then send one CMO to the home
node and are answered on its CmoAck: DONE, or ERROR when the CmoAck carries
``error``. CBO.ZERO sends no CMO.

==========  ================================  ==================================  ================
Operation   Line in M                         Line in E or S, or absent           CMO sent
==========  ================================  ==================================  ================
CBO.CLEAN   WRITE_CLEAN of the line, which    unchanged                           CLEAN_SHARED
            then stays in E
CBO.FLUSH   WRITE_BACK, line invalidated      E and S invalidated, absent         CLEAN_INV
                                              unchanged
CBO.INVAL   WRITE_BACK, line invalidated      E and S invalidated, absent         MAKE_INV
                                              unchanged
CBO.ZERO    all eight words written 0, M      line obtained as for an AMO, then   none
                                              all eight words written 0, M
==========  ================================  ==================================  ================

A CBO waits before it acts on the local copy until no read of its line is
outstanding (see Coherent link), so a line being fetched when the CBO is taken
is installed first and then cleaned or invalidated. CBO.INVAL thus never
discards dirty data. It behaves as CBO.FLUSH in this
cache, which the RISC-V CMO extension permits, and differs only in its CMO.
Every invalidation gives a release on ``rel_valid_o``. A CBO whose line needs a
write-back slot while the write-back buffer is full waits for a free slot.
A READ_L2 of the line counts as a read here, and it is held back until the
CmoAck like the other reads.

While the WRITE_CLEAN of a CBO.CLEAN waits in the write-back buffer, its line
stays in E and is never chosen as a victim. Snoops to it are not held. They
take their data from the buffer as the snoop table shows. When the CmoAck
carries ``error``, the local effects of the table above stand and only the
home node's part of the CMO is missing.

CBO.ZERO is answered DONE after its zeros are written, or ERROR if the home
node answers its read with an error (when that error answers its untracked read
while it waits in the retry queue, it may instead send a new READ_UNIQUE from an
MSHR entry and be performed). Its old data are never returned to the
core or to a snoop: the line is locked from its fill until the zeros are
written, and it is written with correct check bits, clearing any error or
poison in the line.

Order, retry and answers
------------------------

AMO, LR, SC and the CBOs are *ordered requests*, like STOREs. Each takes part
in the retry state exactly as a STORE does: it is answered RETRY in t+5 in the
same cases (retry state without ``restart``, pending store miss outstanding, a
lost bank slot or hazard, a tag or state parity error in its set, retry queue
full), and ``restart`` on it leaves the retry state. An RFO and loads are not
affected.

The cache performs one ordered request other than a STORE at a time. Once it
has taken one (not answered it RETRY in t+5), that request is *outstanding*
until it is answered, and every STORE, AMO, LR, SC and CBO accepted in the
meantime is answered RETRY, as for the pending store miss. One taken in the
cycle of that answer is performed after it. So is any of them
on port 1 in the same cycle as an ordered request taken on port 0. An
ordered request is therefore performed after every older STORE and before
every younger one, and the core resends the younger ones after its answer,
starting with ``restart``.

==================================================  ===========================================
Request                                             Answer
==================================================  ===========================================
any, RETRY condition of a STORE                     RETRY in t+5
any, near a lost way                                ERROR in t+5 (see Errors at the ports)
illegal SC, or illegal AMO or LR with line in E/M   ERROR from t+6
SC that fails                                       DONE, ``data`` 1, from t+6
AMO, LR, SC, CBO.ZERO with line in E or M           DONE from t+6, within t+160
AMO, LR, CBO.ZERO that misses                       DONE or ERROR after its fill, within 160
                                                    cycles of the fill's second beat unless the
                                                    fill waited for a write-back slot
CBO.CLEAN, CBO.FLUSH, CBO.INVAL                     after the CmoAck, within 16 cycles
==================================================  ===========================================

An AMO, LR or CBO.ZERO whose line request waited in the retry queue comes
back from it like such a STORE, and may then also be answered RETRY. A request
that is still waiting at a store port in the cycle of this late RETRY, or of
the RETRY after an error found by an ordered request's own pass (see Errors at
the ports), is answered RETRY even with ``restart`` set, because the core must
restart from the ordered request.

The sequencer hands its answer to the request's port, which gives it in the
first cycle without another answer. While it waits, the port's ready is low.
The bounds above include this wait.
The ``data`` of an answer other than AMO, LR and SC DONE is not defined.

Line release
============

===================  ====  ==========  =====================================================
Signal               Dir   Type        Meaning
===================  ====  ==========  =====================================================
``rel_valid_o``      out   1           a line was released in this cycle (a pulse)
``rel_line_o``       out   42          its line address
===================  ====  ==========  =====================================================

A release is given for every line that is invalidated (snoop, error), evicted
(clean or dirty), or downgraded from E or M to S, and for a load fill that
answered its loads without being installed. The core uses the releases to order
its speculative loads under TSO. The rule the core may rely on is this. A load
answered in an earlier cycle than the release of its line, or in the same
cycle, may have read the old copy. A load of that line answered in a later
cycle never returns data older than the release. For example, if a SnpUnique
releases line L in cycle 100, a load of L answered in cycle 100 may return the
value from before the snoop, while one answered in cycle 101 returns a value
from a fill that was requested after the release. For a fill that was not
installed, the release comes after every load served by that fill was answered
and before its CompAck. A snoop that finds the line absent gives no release.

A clean way invalidated because its tag failed its parity is released under
its stored tag. A single flip makes that tag differ from the line that was
held in one bit, and the cache cannot tell which, so for this release the core
may see a line one tag bit away from the line its loads read.

Coherent link
=============

The link has four channels. Requests and responses use transaction IDs, and
every response carries the line address.

Request channel (cache to home)
-------------------------------

==========================  ====  ================  ====================================================
Signal                      Dir   Type              Meaning
==========================  ====  ================  ====================================================
``req_valid_o``             out   1                 a flit is offered (some part is valid)
``req_ready_i``             in    1                 home takes the flit
``req_credit_i``            in    1                 one header credit per cycle high
``req_o.hdr_valid``         out   1                 header part valid (uses one credit)
``req_o.hdr_id``            out   6                 transaction ID
``req_o.hdr_op``            out   ``req_op_e``      request opcode, below
``req_o.hdr_line``          out   42                line address
``req_o.ack_valid``         out   1                 CompAck part valid
``req_o.ack_id``            out   6                 ID of the Data response acknowledged
``req_o.wb_valid``          out   1                 write-back data part valid
``req_o.wb_id``             out   6                 ID of the WRITE_BACK or WRITE_CLEAN
``req_o.wb_beat``           out   1                 0: words 0 to 3, 1: words 4 to 7
``req_o.wb_data``           out   256               four 64-bit words, word 4*beat+i in bits 64i+63:64i
``req_o.wb_poison``         out   4                 bit i set: word i of the beat is poisoned
==========================  ====  ================  ====================================================

One flit can carry a header, a CompAck and a write-back beat at once. Only the
header part needs a credit. The cache counts credits from zero after reset,
adds one in every cycle ``req_credit_i`` is high and spends one per header sent.
It holds at most 63, and the home node must never have more than 63 credits
outstanding to it. The home node returns a credit when it frees the header's
buffer slot.

============================  ========  ===============================================================
Opcode                        Data      Meaning
============================  ========  ===============================================================
``REQ_READ_SHARED``           none      read, S or E wanted. Answered by Data.
``REQ_READ_UNIQUE``           none      read with write permission. Answered by Data granting E.
``REQ_READ_L2``               none      L2-only: the home fetches the line into its own level and answers
                                        L2Ack without data. No ownership changes.
``REQ_WRITE_BACK``            2 beats   dirty line given up. Answered WbAck.
``REQ_WRITE_CLEAN``           2 beats   dirty data written, line kept clean (CBO.CLEAN). Answered WbAck.
``REQ_CLEAN_SHARED``          none      CMO of CBO.CLEAN, answered CmoAck
``REQ_CLEAN_INV``             none      CMO of CBO.FLUSH, answered CmoAck
``REQ_MAKE_INV``              none      CMO of CBO.INVAL, answered CmoAck
============================  ========  ===============================================================

IDs 0 to 55 are used for reads and CMOs, IDs 56 to 63 for write-backs only
(ID 56 + write-back buffer slot). No ID is used by two outstanding requests. A
read ID becomes free when the cache sends the CompAck of its Data response, or
when its L2Ack or CmoAck arrives. A write-back ID becomes free at its WbAck.

The cache never sends a WRITE_BACK or WRITE_CLEAN of a line while a read of
that line from this cache is outstanding. The read counts as outstanding up to
and including the flit that carries the CompAck of its Data, or until its
L2Ack arrives, so the home node never sees a write-back of a line between its
Data response and the CompAck.

A CMO is sent only after every WRITE_BACK and WRITE_CLEAN of its line from this
cache has been acknowledged, and after the CompAck of every read of its line
that the cache sent earlier, or its L2Ack for a READ_L2. From the time a
CBO.CLEAN, CBO.FLUSH or CBO.INVAL is taken until its CmoAck, the cache sends
no read of that line: a miss to it is decided as usual, and its read waits in
its MSHR entry or in the one-shot queue. A read of the line sent before the
CBO was taken is waited for: the CBO waits for its CompAck, or its L2Ack for a
READ_L2. Reads of other lines are not held by it and may be sent ahead of
it. So at the home node
every read of the line from this cache is either
complete before the CMO arrives or sent after its CmoAck. A WRITE_CLEAN follows the same rules as a
WRITE_BACK and uses the ID of its write-back slot.

A WRITE_BACK's two data beats follow its header in order, beat 0 in the same
flit as the header or later, beat 1 in a later flit. No other write-back's
beat comes between the two. Poison marks words whose data were uncorrectable
or poisoned in the cache.

Every Data response, including one with error set, is acknowledged by exactly
one CompAck. The CompAck is sent after the fill has finished its pass through
the cache and every load served by it has been answered. It is never held back
for another request.

Response channel (home to cache)
--------------------------------

==========================  ====  ================  ====================================================
Signal                      Dir   Type              Meaning
==========================  ====  ================  ====================================================
``rsp_valid_i``             in    1                 response flit valid
``rsp_ready_o``             out   1                 cache takes the flit
``rsp_i.id``                in    6                 ID of the request answered
``rsp_i.op``                in    ``rsp_op_e``      DATA, WB_ACK, CMO_ACK, L2_ACK
``rsp_i.line``              in    42                line address of the request
``rsp_i.grant_unique``      in    1                 Data only: 0 grants S, 1 grants E
``rsp_i.error``             in    1                 the request failed
``rsp_i.beat``              in    1                 Data only: beat number
``rsp_i.data``              in    256               Data only: four words of the beat
``rsp_i.poison``            in    4                 Data only: bit i set, word i of the beat is poisoned
==========================  ====  ================  ====================================================

A Data response is two flits, beat 0 then beat 1, with no other response flit
between them (idle cycles are allowed). A Data response with ``error`` set is a
single flit with beat 0 and no data. WbAck, CmoAck and L2Ack are one flit each
and may carry ``error``. The cache may hold ``rsp_ready_o`` low.

A word received with its poison bit set is installed poisoned. A load of it is
answered ERROR and the line is not fetched again. A full store to the word
clears the poison, and a partial store keeps it.

Snoop channel (home to cache)
-----------------------------

==========================  ====  ================  ====================================================
Signal                      Dir   Type              Meaning
==========================  ====  ================  ====================================================
``snp_valid_i``             in    1                 snoop valid
``snp_ready_o``             out   1                 cache takes the snoop
``snp_i.sid``               in    3                 snoop ID, returned in the response
``snp_i.op``                in    ``snp_op_e``      SNP_SHARED or SNP_UNIQUE
``snp_i.line``              in    42                line address
``snp_credit_o``            out   1                 one snoop credit per cycle high
==========================  ====  ================  ====================================================

The home node sends a snoop only while it holds a credit, and spends one per
snoop. After reset the cache grants eight credits, one per cycle, and then one
more each time a snoop's last response flit has been sent, in cycle t+2 for a
flit taken in cycle t once the initial credits have been granted. The
testbench must not rely on the cycle in which the initial credits arrive.
``snp_ready_o`` is high in every cycle out of reset. A snoop ID is not reused
until the response to its snoop has been received.

Snoop response channel (cache to home)
--------------------------------------

==========================  ====  ================  ====================================================
Signal                      Dir   Type              Meaning
==========================  ====  ================  ====================================================
``srsp_valid_o``            out   1                 response flit valid
``srsp_ready_i``            in    1                 home takes the flit
``srsp_o.sid``              out   3                 snoop ID
``srsp_o.shared``           out   1                 the cache keeps a copy in S
``srsp_o.has_data``         out   1                 dirty data follow in this flit and the next
``srsp_o.beat``             out   1                 beat number
``srsp_o.data``             out   256               four words of the beat
``srsp_o.poison``           out   4                 bit i set: word i of the beat is poisoned
==========================  ====  ================  ====================================================

A response without data is one flit with ``has_data`` clear. A response with
dirty data is two flits, beat 0 then beat 1, with ``has_data`` set in both.
Snoop responses may come in any order relative to the snoops.

=====================  ==========================  =====================  ============  ========
Line found             Snoop                       Result                 ``shared``    Data
=====================  ==========================  =====================  ============  ========
absent                 either                      I                      0             no
S                      SNP_SHARED                  S                      1             no
S or E                 SNP_UNIQUE                  I                      0             no
E                      SNP_SHARED                  S                      1             no
M                      SNP_SHARED                  S, clean               1             yes
M                      SNP_UNIQUE                  I                      0             yes
write-back buffer      either                      I                      0             yes
E or S, in buffer      SNP_SHARED                  S                      1             yes
E or S, in buffer      SNP_UNIQUE                  I                      0             yes
=====================  ==========================  =====================  ============  ========

A line in the write-back buffer whose WRITE_BACK has not been sent is dropped
after the snoop takes its data, and its WRITE_BACK is never sent. One that was
already sent stays until its WbAck. Dirty data returned by SNP_SHARED leave the
line clean, so the home node must write them to its level. A line is present
clean and in the write-back buffer at once ("in buffer" above) only while the WRITE_CLEAN of a
CBO.CLEAN is buffered, and the data then come from the buffer. A snoop to a
line locked by an AMO, LR, SC or CBO.ZERO waits for the lock (see The line
lock).

A snoop's last response flit is sent within 40 cycles of the later of its
acceptance and the end of the lock on its line, provided that no older snoop
is still queued in the cache, no fill, write-back or CBO of this cache is in
progress and ``srsp_ready_i`` stays high. The figure includes reading a dirty
line. Under other traffic a snoop waits for the snoops ahead of it and for
maintenance-lane room, and no bound is given.

Home node obligations
=====================

The cache is correct only against a home node that keeps these rules. The
testbench home model keeps them and checks the cache against them.

1. Transactions on one line are serialized at the home node.
2. Every request is answered exactly once with its own response type: Data for
   READ_SHARED and READ_UNIQUE, L2Ack for READ_L2, WbAck for WRITE_BACK and
   WRITE_CLEAN, CmoAck for the CMOs. Every response carries the request's line
   address.
3. The home node snoops a cache for a line only after that cache has sent the
   CompAck of every Data response for that line that the home node sent it.
4. It grants S or E, never M. READ_UNIQUE is granted E. E is granted only when
   no other cache holds the line. Data pulled from an owner by a snoop are
   written to the home level before the line is granted again.
5. Every read is answered with data, including a READ_UNIQUE from a cache that
   holds the line in S. There is no dataless upgrade.
6. WRITE_BACK ends the cache's ownership. A WRITE_BACK from a cache that is not
   the owner (a snoop took the line meanwhile, or the line was in S when its
   state failed its parity) is acknowledged and its data discarded.
   WRITE_CLEAN writes the data to the home level and keeps the cache as owner.
   A WRITE_CLEAN from a cache that is no longer the owner is acknowledged and
   its data discarded.
7. Data in a snoop response are taken only from the cache recorded as the
   line's owner and are discarded otherwise. A cache keeps a sent WRITE_BACK
   until its WbAck and answers snoops with the buffered data until then, so a
   snoop that reaches it after the home node took the WRITE_BACK returns
   stale data.
8. The home node may snoop a cache that no longer holds the line, because
   clean lines are evicted silently.
9. Credits start at zero after reset, and the home node returns its initial
   header credits one per cycle.
10. It accepts CompAcks, write-back beats and snoop responses without waiting
    for anything on its response or snoop channels or for a header credit. It
    may hold ``req_ready_i`` and ``srsp_ready_i`` low for a while, but it never
    waits on the cache to raise them.
11. It sends a Data response's two beats in order with no other response flit
    between them.
12. A Data response with ``error`` set leaves the cache unrecorded as a holder.
    Poisoned words are marked per word.
13. The home node and the cache share one reset. Transactions in flight at
    reset are abandoned on both sides.
14. A CMO is applied to the copies held by the other caches before its CmoAck
    is sent. CLEAN_SHARED sends SNP_SHARED to another cache recorded as the
    line's owner (granted E), which keeps S. CLEAN_INV and MAKE_INV send
    SNP_UNIQUE to every other cache that may hold the line. Dirty data returned
    by these snoops are written to the home level (obligation 4), for MAKE_INV
    as well, so no CMO changes a value in memory. The issuing cache is not
    snooped for its own CMO. After CLEAN_INV and MAKE_INV the issuing cache is
    recorded as not holding the line, and after CLEAN_SHARED its record is
    unchanged. A CMO is answered with ``error`` only when the home node cannot
    perform it. The home model never sets it unless a test asks for it.

Miss modes at the link
======================

A miss is a *demand* (load, STORE, or the line request of an AMO, LR or
CBO.ZERO) or
*prefetch-class* (an RFO, or a request of the prefetch queue). Whatever the
mode, at most one read request per line is outstanding from the cache. A read for a line
is never sent while a WRITE_BACK of that line is waiting in the cache or has
been sent and not acknowledged. A read for a line that has an outstanding
READ_L2 waits for the L2Ack: a demand for such a line takes no MSHR entry and
sends nothing, waits in the retry queue for the L2Ack and then misses again
(answered RETRY when the retry queue is full). A load asks for READ_SHARED and
a store for READ_UNIQUE, and so do AMO, LR and CBO.ZERO. A prefetch asks for
READ_SHARED and an RFO for READ_UNIQUE. An SC, CBO.CLEAN, CBO.FLUSH and
CBO.INVAL never send a read.

A miss whose line already has a read outstanding sends nothing and waits for
that fill. A store that needs E while the outstanding read may be granted S
waits for the fill. When the fill grants S, the cache installs it, sends its
CompAck and only then sends READ_UNIQUE for the store.

When a miss needs a new MSHR entry, the MODE register decides. ``W`` is the
WATERMARK register. A prefetch-class miss may allocate an entry only while the
number of busy entries after its allocation is at most ``W``. A demand may take any free entry.

===============================================  ======================  =====================  ======================  ==============================
Case                                             STANDARD (0)            HOMELESS (1)           HOMELESS_D2P (2)        RECLAIM (3, reset)
===============================================  ======================  =====================  ======================  ==============================
Prefetch-class, may allocate                     entry, own read         entry, own read        entry, own read         entry, own read
Prefetch-class, may not allocate                 dropped, nothing sent   READ_L2                READ_L2                 untracked read, fills the cache
Demand, free entry                               entry, own read         entry, own read        entry, own read         entry, own read
Demand, no free entry, a reclaimable             retry queue, nothing    retry queue, nothing   retry queue, one        reclaims the lowest-numbered
prefetch entry exists                            sent                    sent                   READ_L2                 such entry, own read
Demand, no free entry, none reclaimable          retry queue, nothing    retry queue, nothing   retry queue, one        retry queue, one untracked read
                                                 sent                    sent                   READ_L2
===============================================  ======================  =====================  ======================  ==============================

An *untracked read* is a READ_SHARED or READ_UNIQUE that has no MSHR entry. Its
Data response is installed, merged into an MSHR entry that has since been
allocated for the line, or dropped, and is always acknowledged. A demand in the
retry queue issues at most one READ_L2 or untracked read in all, and its later
retries never issue another. A demand answered RETRY because the retry queue
was full sends nothing.

In modes 1 to 3 the READ_L2 requests and untracked reads that belong to no MSHR
entry wait for the request channel in a queue of four (the one-shot queue),
which prefetch-class misses and demands share. A read takes its place when its
miss is decided and leaves the queue when its header is first valid on the
request channel, or when a demand allocates an entry for its line before then.
A miss decided in that cycle can use the place again. A prefetch-class miss
(an RFO or a prefetch of the prefetch queue) that may not allocate is dropped,
sends nothing and is counted in CNT_PF_DROP when it finds the queue full. The
queue is full when the reads that it holds at the start of the cycle and those
placed by lower-numbered miss ports in the same cycle number four. For
example, with one read held and two RFOs a cycle above the watermark, the
first cycle places two reads and, if no header leaves, the second cycle
places one and drops one. A demand that finds the queue full waits in the
retry queue and sends nothing.

A prefetch entry can be reclaimed until the first beat of its Data response is
accepted. If its request was already sent, the request continues as an
untracked read. If it was not sent, it never will be. The demand writes into
the entry within two cycles of its tag result and sends its own read.

A demand reclaims the lowest-numbered prefetch entry that is reclaimable in
the cycle its miss is decided, and the demands of one cycle take different
entries. A prefetch entry is not reclaimable in a cycle in which:

- its read is the next read header for the request channel and waits to be
  sent,
- the first beat of its Data response is accepted,
- a fill pass of its line is in the maintenance lane,
- its parity check has failed, or
- a load or store miss of the same cycle hits the entry.

The demand then takes the next reclaimable entry. If none is left, it goes on
as in the row "none reclaimable" of the mode table. For example, with every
entry held by prefetches and entry 0's read waiting for a credit, a demand
reclaims entry 1, and entry 0's read is sent.

One read at a time waits as the next read header. It holds that place up to
and including the cycle before its header is first valid on the request
channel, and it counts as sent from that cycle on. Another read can take the
place at the end of that last cycle, or at the end of any cycle in which the
place is empty. A read that is picked for the place in the decision cycle has
not taken it yet, so its entry is still reclaimable, and a reclaim keeps the
read from ever being sent. In the example above, a demand decided in the last
cycle before entry 0's header is valid still reclaims entry 1, although entry
1's read would have taken the place at the end of that cycle. A demand
decided one cycle later finds entry 0 sent and entry 1's read waiting, so it
reclaims entry 0, whose read continues untracked.

A demand that finds an untracked read outstanding for its line adopts it: it
takes an entry and sends nothing, and the untracked fill serves it. A store
that adopts a READ_SHARED follows the upgrade rule above.

ID limits. Prefetch-class entries, untracked reads and READ_L2 requests
together hold at most ``56 - MSHR_ENTRIES`` IDs (40 with 16 entries), and
untracked reads and READ_L2 requests together at most 32. A new prefetch-class
allocation, untracked read or READ_L2 is made only while both limits hold after
it. Otherwise a prefetch-class miss is dropped and a demand goes to the retry
queue without sending anything. A reclaim moves a sent prefetch to the
untracked count without a check, so the count of 32 can be exceeded through
reclaims only. These limits leave an ID for every demand entry.

A mode written over APB applies to decisions made after the write. Entries
already allocated keep their class.

The prefetcher sends its lines as prefetch-class READ_SHARED misses, so they
follow the same table and limits (see Prefetcher).

Prefetcher
==========

The prefetcher has two engines, which learn from the loads that the core
sends. The stride engine learns the stride of each load PC and, once a stride
repeats, fetches lines up to ``DISTANCE`` strides ahead of the load that
triggered it. The delta engine learns a repeating pattern of line deltas of
each load PC, such as +1 +2, and fetches lines up to ``DISTANCE`` steps of the
pattern ahead. Neither fetches outside the triggering load's 4 KB page.
PF_CTRL.ENGINE selects the stride engine (the reset value), the delta engine
or both. Its lines enter the load lanes as prefetch operations,
which look up the tags like loads and, on a miss, become prefetch-class
READ_SHARED misses decided by the mode table. A prefetch is never answered at a
port. The prefetcher runs while PF_CTRL.ENABLE is set. ``DISTANCE`` is
PF_CTRL[13:8].

Every rule below is exact, so a reference model fed with the accepted loads
and the cycle in which each one was accepted predicts every line offered to
the prefetch queue and the cycle in which it is offered. Which of them the
queue keeps, and when a lane takes them, also depends on the lanes' other
sources (below).

Training
--------

A load trains once, on its first pass, if it was accepted at a load port, its
translation hit without a fault, and ENABLE is set in the cycle in which it is
offered (below). Loads answered TLB_MISS or TLB_FAULT, replays, retry-queue
passes and merged-load returns do not train. A load accepted in cycle *t* is
offered for training in cycle t+2, and the loads offered in one cycle are
taken in port order, port 0 first.

The offered loads enter an 8-entry training queue at the end of the cycle. The
queue takes them in port order while the entries it held at the start of the
cycle plus those taken stay at most 8. The others are dropped and counted in
CNT_PF_TRAIN_DROP. In every cycle that begins with the queue non-empty, its
oldest entry leaves, and its table entry is updated in the next cycle. With
empty queues, a load accepted in cycle *t* leaves the queue in cycle t+3 and
updates its entry in t+4. Each update sees every earlier one.

Both engines take the same loads from the one training queue, in the same
cycle, and each updates its own table. The rules of this section and the next
are those of the stride engine, and the delta engine has its own (Delta
engine).

The stride table has 1,024 entries and is direct-mapped on the 16-bit load PC
(``ld_req_i[p].pc``). Bit 0 of the PC is not used.

===============  ======  =================================================================
Field            Bits    Meaning
===============  ======  =================================================================
index            10      ``pc[10:1] ^ {5'b0, pc[15:11]}``, the entry's position
tag              5       ``pc[15:11]``
last             16      ``paddr[15:0]`` of the last training load that moved the entry
stride           12      two's complement, -2048 to 2047 bytes
conf             2       confidence, 0 to 3
ahead            6       strides already prefetched ahead of the last trigger
front            12      page offset of the last line prefetched
===============  ======  =================================================================

All entries are invalid after reset and after ENABLE is cleared. A training
load at physical address ``a`` has page offset ``o = a[11:0]`` and low address
``A = a[15:0]``. It updates the entry at its index as follows. ``delta`` is
``A - last`` and ``back`` is ``last - A``, both modulo 65536 and read as signed
16-bit numbers, and ``m*stride`` is the sign-extended product as a signed
16-bit number.

1. Invalid entry or another tag: the entry becomes tag, ``last = A``,
   ``stride = 0``, ``conf = 0``, ``ahead = 0`` and ``front = o``. Nothing is
   prefetched.
2. ``delta == 0``: the entry is unchanged. Nothing is prefetched.
3. Ahead: ``delta == m*stride`` for some m of 1, 2, 3 or 4 (the smallest such
   m counts). ``conf`` is incremented, saturating at 3, and ``last = A``. If
   the new ``conf`` is 2 or more, the load is a *trigger* (below). Otherwise
   ``ahead = 0``.
4. Behind: not rule 3, and the load lies up to 32 strides behind ``last`` in
   the stride's direction, that is ``0 < back <= 32*stride`` for a positive
   stride and ``32*stride <= back < 0`` for a negative one. Here ``32*stride``
   is taken as 32767 or -32768 when it does not fit in 16 bits. The entry is
   unchanged. Nothing is prefetched.
5. Otherwise, if ``conf > 0``: ``conf`` is decremented, ``last = A`` and
   ``ahead = 0``.
6. Otherwise (``conf == 0``): ``stride = delta`` if ``delta`` lies between
   -2048 and 2047, and 0 if not. ``last = A`` and ``ahead = 0``.

Rules 3 and 4 keep a stream trained when its loads reach the table out of
order, as they do when one port stalls longer than the others. For example,
with a stride of 64 and ``last`` at 0x1240, a load at 0x1200 is behind and
leaves the entry alone, and a load at 0x12C0 is ahead by m = 2. A stride of 0
matches neither rule.

Distance, degree and page
-------------------------

A trigger extends the entry's run of prefetched strides by up to three (the
degree). The step ``s`` is the stride, except that a stride between -63 and
63 bytes steps by one line (``s`` is 64 or -64 with the stride's sign). With
``last`` the value before the update:

- The load *crossed* a page if ``a[15:12] != last[15:12]``.
- The run moved by *r* steps. For a stride of 64 bytes or more either way,
  r is the m of rule 3. For a smaller stride, r is the number of lines
  moved, ``A[15:6] - last[15:6]`` for a positive stride and
  ``last[15:6] - A[15:6]`` for a negative one.
- The base count ``b`` is 0 if the load crossed or ``ahead <= r``, and
  ``ahead - r`` otherwise.
- The start ``f`` is ``front`` if ``b > 0``, and ``o`` if ``b == 0``.
- Candidate *k* (k = 1, 2, 3) is the offset ``f + k*s``, computed without
  wrapping. It is sent if ``0 <= f + k*s <= 4095``, ``b + k <= DISTANCE`` and
  candidates 1 to k-1 were sent.
- The line of a sent candidate is ``{a[47:12], (f + k*s)[11:6]}``.
- With *n* candidates sent, the entry keeps ``ahead = b + n`` and
  ``front = f + n*s`` (``front = f`` when n is 0).

A DISTANCE of 0 sends nothing. Lines of one trigger are offered to the
prefetch queue together, nearest first, three cycles after the trigger left
the training queue. A trigger accepted in cycle *t* with empty queues therefore
has its lines in the prefetch queue from cycle t+7.

Example, with DISTANCE 32. Loads from one PC step 64 bytes from offset 0x000
of a page. The first load allocates the entry, the second sets the stride
(rule 6) and the third raises ``conf`` to 1. The fourth load (0x0C0) raises it
to 2 and is the first trigger, with ``b = 0``, and sends offsets 0x100, 0x140
and 0x180 (``ahead = 3``). The fifth (0x100) has ``b = 2`` and sends 0x1C0,
0x200 and 0x240 (``ahead = 5``). Each trigger adds two to ``ahead`` until it
reaches 32, after which each trigger sends one line, 32 lines ahead of itself.
Near the end of the page fewer lines fit, and the load at offset 0x000 of the
next page crosses, so it starts again from ``b = 0`` with candidates 0x040,
0x080 and 0x0C0 of its own page.

Delta engine
------------

The delta table has ``PF_DELTA_ENTRIES`` entries (128, or 64 or 256) and is
direct-mapped on the load PC. With ``W`` index bits (7 at 128 entries), the
index is ``pc[W:1] ^ W'(pc[15:W+1])``, the high PC bits zero-extended or cut to
``W`` bits, and the tag is ``pc[15:W+1]``. Bit 0 of the PC is not used. Deltas
and steps are counted in lines. A training load at physical address ``a`` has
the line ``L = a[15:6]`` and the page line ``l = a[11:6]``.

===============  ======  =================================================================
Field            Bits    Meaning
===============  ======  =================================================================
tag              15-W    ``pc[15:W+1]``
last             10      ``a[15:6]`` of the last training load that moved the entry
history          6 x 8   the last six line deltas ``h0`` (newest) to ``h5``, each signed
                         7 bits (-64 to 63) with a valid bit
period           3       ``p``, 1 to 4, of the pattern last matched, or none
ahead            6       steps already prefetched ahead of the last trigger
front            6       page line of the last line prefetched
phase            2       ``ahead`` modulo ``p``, the front's place in the pattern
===============  ======  =================================================================

All entries are invalid after reset and while the engine is not selected (see
Engine selection). The valid bits of the history always form a prefix
``h0`` to ``h(V-1)``, and *shifting in* a delta moves every delta one place
older, drops ``h5`` and makes the new delta a valid ``h0``. The history has
*period p* when ``h(p+1) == h1`` and ``h(p) == h0``, the four places valid.
An entry with a period is *locked*, and its pattern is taken to repeat, so the
steps after ``last`` are ``s1 = h(p-1)``, ``s2 = h(p-2)`` and so on down to
``h0``, then ``h(p-1)`` again: in general ``sk = h((p-k) mod p)``. The lines
that the pattern passed before ``last`` are ``P1 = last - h0``, ``P2 = P1 -
h1`` and so on, one for each valid delta.

The update of the entry at the load's index uses ``d = L - last``, modulo
1024 and read as a signed 10-bit number. Sums are taken as integers, without
wrapping, unless they are compared with ``d``, which is done modulo 1024. The
first rule that applies is taken.

1. Invalid entry or another tag: the entry becomes tag, ``last = L``, an empty
   history, no period, ``ahead = 0``, ``front = l`` and ``phase = 0``. Nothing
   is prefetched.
2. ``d == 0``: the entry is unchanged. Nothing is prefetched.
3. On the pattern: the entry is locked and ``d == s1``. ``s1`` is shifted in,
   ``last = L``, the period is kept, and the load is a *trigger* that moved
   ``r = 1`` step.
4. Steps skipped: the entry is locked with ``p`` of 2 or more, and ``d == s1 +
   s2`` (``r = 2``) or, failing that, ``d == s1 + s2 + s3`` (``r = 3``). ``s1``
   to ``sr`` are shifted in, in that order, as if the skipped loads had been
   seen, ``last = L``, the period is kept, and the load is a trigger that moved
   ``r`` steps.
5. Passed: the entry is locked and ``L`` is one of ``P1`` to ``PV``, compared
   modulo 1024 as ``d`` is (``d == -(h0 + ... + h(i-1))`` for ``Pi``). The entry
   is unchanged, and so is its run. Nothing is prefetched.
6. Otherwise ``last = L``. If ``d`` lies outside -64 to 63 the history is
   emptied and the entry has no period. If not, ``d`` is shifted in and the
   period becomes the smallest ``p`` of 1 to 4 that the history now has, or
   none. With a period the load is a trigger whose run starts again (below).
   Without one, ``ahead = 0``, ``front = l`` and ``phase = 0``, and nothing is
   prefetched.

Rule 3 keeps a period for as long as the pattern goes on, so a pattern such
as +1 +1 +1 +2 stays at period 4 once it has been found, instead of flipping to
1 and 3 on its runs of equal steps. A new period is only taken when the
pattern breaks, and the smallest that the six deltas show is then taken.
Rules 4 and 5 keep a locked pattern through training loads of one PC swapped
by up to two places. A load that comes early moves the pattern on by the steps
that it skipped, and the loads that it overtook then land on passed lines and
change nothing. Rule 4 is not used at period 1, which the stride engine covers,
so that a longer pattern with runs of one step can still be found.

A trigger extends the entry's run of prefetched steps by up to three (the
degree), as in the stride engine. With ``last`` and ``ahead`` the values
before the update, and ``tk = h((p-k) mod p)`` for k of 1 or more in the
history after it, so that ``t1`` is the step after the load's own line:

- The load *crossed* a page if ``a[15:12] != last[9:6]``.
- The base count ``b`` is 0 if the load crossed, if it is a trigger of rule 6,
  or if ``ahead <= r``, and ``ahead - r`` otherwise.
- The start ``f0`` is ``front`` if ``b > 0``, and ``l`` if ``b == 0``. The
  step after ``f0`` is ``t(b+1)``.
- Candidate *k* (k = 1, 2, 3) is the page line ``fk = f0 + t(b+1) + ... +
  t(b+k)``. It is *reached* if ``0 <= fk <= 63``, ``b + k <= DISTANCE`` and
  candidates 1 to k-1 were reached.
- A reached candidate is offered to the prefetch queue unless ``fk`` equals
  ``l`` or the page line of an earlier reached candidate. Its line is
  ``{a[47:12], fk}``.
- With *n* candidates reached, the entry keeps ``ahead = b + n``, ``front =
  fn`` (``f0`` when n is 0) and ``phase = (b + n) mod p``.

A DISTANCE of 0 sends nothing. The lines of a trigger are offered together,
nearest first, in the same cycle as those of a stride trigger, three cycles
after the load left the training queue, and DISTANCE is taken as for the
stride engine.

Example, with DISTANCE 32. Loads from one PC visit lines 0, 1, 3, 4, 6 and 7
of a page, a pattern of +1 +2. The first load allocates the entry, and the
next three shift in +1, +2 and +1 without a period. The load on line 6 shifts
in +2, and the history +2 +1 +2 +1 (``h0`` first) has period 2. It is a
trigger of rule 6 with ``b = 0`` and steps ``t1 = h1 = +1``, ``t2 = h0 =
+2``, ``t3 = +1``, so it sends lines 7, 9 and 10 and keeps ``ahead = 3``,
``front = 10`` and ``phase = 1``. The load on line 7 is on the pattern (``s1
= h1 = +1``, rule 3) and moved one step, so ``b = 2``. In the history after
it, +1 +2 +1 +2 +1, the steps ``t3``, ``t4`` and ``t5`` are +2, +1 and +2,
and it sends lines 12, 13 and 15 from the front (``ahead = 5``). If the load
on line 9 then reaches training before the one on line 7, rule 4 takes it as
two steps (+1 +2) from line 6, and the load on line 7 that follows lands on
``P1`` and changes nothing.

Engine selection
----------------

PF_CTRL.ENGINE selects the engines: 0 stride (reset), 1 delta, 2 both. A
write of 3 is stored as 2. An engine that is not selected neither trains nor
sends. At the end of the first cycle in which ENABLE is set and an engine is
not selected, its table is invalid and its triggers then in flight are
discarded, so a trigger's lines are offered only if its engine was selected in
the cycle of its update and in the two cycles after it. The training queue
serves every setting, and a change of ENGINE alone leaves it as it is.

With both engines selected, each load updates both tables, and at most one
engine sends lines for it. If the stride update is a trigger (rule 3 of the
stride table, whatever its candidates), the stride engine's lines are sent.
If the delta update is a trigger too, its lines are not sent, and the delta
entry, as its own rules left it, gets ``ahead = 0``, ``front = l`` and
``phase = 0``, because it counted lines that were never offered. Otherwise,
if the delta update is a trigger, the delta engine's lines are sent, and the
stride entry is as its own rules left it. So at most three lines reach the
prefetch queue in a cycle, as with one engine. An engine whose entry is left
alone (stride rules 2 and 4, delta rules 2 and 5) keeps its run, so a stream
that both engines follow keeps the stride engine's run when its loads reach
training out of order. The prefetch queue, the forced slots, the history
table, usefulness, lateness and every mode rule treat the lines of both
engines alike.

The counters CNT_PF_STRIDE_LINES and CNT_PF_DELTA_LINES count the lines that
each engine offers to the prefetch queue, in the cycle in which they are
offered, whether or not the queue takes them.

Prefetch queue and issue
------------------------

The prefetch queue has ``PFQ_ENTRIES`` entries (16, or 8 to 16). At the end of
a cycle it takes the lines offered to it, nearest first. A line that an entry
held at the start of the cycle already holds is discarded without a count. The
others are taken while the entries held at the start of the cycle plus those
taken stay at most ``PFQ_ENTRIES``, and the rest are counted in CNT_PF_DROP.
Lines leave in the order they arrived.

The oldest line is offered to the load lanes from the cycle after it arrives.
In a normal cycle it is taken by the lowest-numbered load lane whose S0 slot no
other source wants: the port's valid is low, no merged-load return enters the
lane, the lane's replay queue is empty, and the retry queue offers the lane no
load. Nothing else about the lane matters, because a prefetch never replays
and so takes no room in the replay queue.

Because a busy port may never leave its slot empty, the prefetcher also takes
*forced slots*. The decision for cycle *c* is made from the state registered at
the end of cycle c-1, so it never depends on a valid of cycle *c*. Cycle *c* is
a forced cycle for port *p* when all of these held in cycle c-1:

- ENABLE was set, and the prefetch queue held at least two lines, or one line
  that had been offered for at least 3 earlier cycles without being taken (its
  *wait*, counted from 0 in the first cycle it is offered, was at least 3).
- Cycle c-1 was not a forced cycle, so forced cycles are at least 2 cycles
  apart. This is the forced-slot period.
- A prefetch-class miss would not have been dropped by the limits: the
  prefetch-class ID limit (``56 - MSHR_ENTRIES``) had room, and either the
  busy MSHR entries were below WATERMARK or the mode was not STANDARD and the
  untracked ID limit of 32 had room. These are the registered counts that the
  miss decision uses.
- Port *p* was picked as below.

The port is picked in the order 0, 1, 2, 0, starting from the port after the
port of the last forced cycle (port 0 after reset). A port is *idle* when it
accepted no load whose translation hit without a fault in cycles c-66 to c-4
(those offered for training in cycles c-64 to c-2, see Training), and *held*
when it was forced in one of cycles c-5 to c-1. Port *p* is the first idle
port that is not held. If no port is idle, it is the first port that is not
held, and one always exists because forced cycles are at least 2 cycles apart.
If some port is idle but every idle port is held, cycle *c* is not a forced
cycle, because the line is left to the idle ports' free slots. Clearing ENABLE
does not restart the order. For example, while a stream on port 0 alone offers
a load every other cycle, ports 1 and 2 are idle, and the forced cycles go to
them and never lower port 0's ready. Ports that share a stream stay busy and
take the forced cycles in turn.

In a forced cycle ``ld_req_ready_o[p]`` is low, and lane *p* takes the oldest
line of the prefetch queue ahead of a replayed load and a retry-queue load. A
merged-load return still goes first, and the forced slot then goes unused. If
the queue was emptied in cycle c-1 (the line was taken elsewhere and no other
line remained, or ENABLE was cleared), the slot also goes unused. No other lane
takes a prefetch in a forced cycle.

A line that has been offered in 64 cycles without being taken (its wait is 63
in the last of them) leaves the queue at the end of that cycle. It is counted
in CNT_PF_STALE and never sent. The forced slots and the stale drop bound the
cost to the core. The prefetcher lowers a port's ready in at most one cycle of
any 6 consecutive cycles, so a load waits at most one cycle for a forced slot,
on top of the waits that the lane's other sources cause.

A prefetch taken into S0 in cycle *c* reads the tags in S1 and S2 like a load
and is decided in S3 (cycle c+3). A prefetch whose line is present ends there,
and so does one that meets a load replay condition of the lane (a tag write to
its set, a fill in progress for its line, no free miss port). Neither is
counted. Any other prefetch is a prefetch-class miss and follows the mode
table. It sends nothing, and is counted in CNT_PF_DROP, when its line has an
MSHR entry, a read outstanding, a one-shot read waiting to be sent, a
write-back waiting or a fill being claimed, when another miss of the same
cycle asks for the line, when a demand is decided on a higher-numbered miss
port in the same cycle, or when the mode, the limits or a full one-shot queue
drop it. A prefetch sent as an untracked read or READ_L2 is not counted.

A write to PF_CTRL takes effect in the cycle after its APB access phase. While
ENABLE is clear, nothing trains and nothing is offered to the lanes. At the end
of the first cycle with ENABLE clear, both queues are empty, both tables
are invalid, and every training load and trigger then in flight is discarded, so
a load offered for training in that cycle or later does not train. Setting
ENABLE again starts from invalid tables. DISTANCE and ENGINE may be changed at any time,
and each trigger uses the value in effect in the cycle in which its entry is
updated (t+4 for a load accepted in cycle *t* with empty queues).

Usefulness and lateness
-----------------------

A line installed by a fill that no demand has joined has its prefetch bit set:
the fill's MSHR entry is still a prefetch-class entry, or the fill answers an
untracked prefetch-class read that no demand adopted. The first load hit on the
line counts CNT_PF_USEFUL and clears the bit. Every other install leaves the bit
clear. A demand that merges into a prefetch-class entry, or adopts an untracked
read, makes it a demand entry, so that fill leaves the bit clear. An RFO is
prefetch-class, so a line that its fill installs has the bit set, and a store
hit does not clear it.

The 16-entry prefetch history table records every line taken into a lane as a
prefetch, in a circular order that overwrites the oldest entry. Each load or
STORE miss reported in S3 marks the entries holding its line. The first beat of
every Data response removes the entries holding its line, and if the request
it answers was prefetch-class when it was sent and one of those entries was
marked, it counts one CNT_PF_LATE. Each event takes effect in the cycle after it happens,
in this order: the Data beat, then the demand misses, then the recorded line,
which is already marked by a demand miss to its line in the same cycle.

Where requests meet
===================

This section lists every pair of operations that can meet on one word, line or
resource, and its outcome. Where the order is free, the reference model must
accept either.

Load and store to one word
  The cache does not order loads against stores of its own core, which
  forwards from its store buffer. A load may return the value of store *W* if
  *W* was accepted before the load was answered and no store that follows *W*
  in the word's order was answered DONE before the load was accepted. The
  word's order is the order in which stores were performed: program order for
  one core and the home node's order of ownership between caches. A load and a
  store accepted in the same cycle may see either value.

Two stores across the ports
  In one cycle port 0 is older. Both are performed in that order, so on one
  word the bytes of port 1 win. If port 0 is answered RETRY, port 1 is too. If
  only port 1 cannot be performed, port 0 is DONE and port 1 RETRY.

Store and snoop to one line
  The two are serialized in the cache and the order is free. If the store goes
  first, a snoop to an E line finds M and returns data that include the store.
  If the snoop goes first, the store finds S or I, misses and becomes the
  pending store miss (or is answered RETRY).

Fill and snoop to one line
  The home node snoops a line only after the CompAck of its fill (obligation
  3), so a snoop that meets a fill belongs to an earlier transaction. A snoop
  still queued for the line goes first and is answered for the state before the
  fill. A snoop that meets a store's upgrade (line in S, READ_UNIQUE
  outstanding) invalidates the S copy, and the Data response then installs the
  line afresh.

Load and fill to one line
  A load that misses on a line whose fill is being installed replays until the
  line is valid, then hits. It never causes a second read. Loads merged into
  the line's MSHR entry are answered from the fill before its CompAck.

AMO, LR or CBO.ZERO and a fill of its line
  An operation taken before the fill's second beat waits for the fill, and
  the line is M afterwards, whatever read the fill answered (an S grant is
  followed by one READ_UNIQUE after the CompAck). One taken after the fill's
  CompAck was sent finds the line as the fill installed it, so an LR leaves
  an E line in E. One taken in between is serialized with the pass that
  installs the line, and the order is free: if the operation goes first the
  line is M, and otherwise it finds the installed state or is answered RETRY
  while the pass is under way.

Reclaim and fill
  A Data beat accepted in the same cycle as a reclaim decision wins: the entry
  is not reclaimed, and the demand takes another entry or goes on as in the
  mode table. The same holds for the other exclusions of Miss modes at the
  link: a read waiting as the next read header, a fill pass of the line, a
  failed parity check, or a miss of the same cycle that hits the entry. After
  a reclaim, the prefetch's fill arrives as an untracked fill
  and the demand's own fill arrives under its own ID.

Write-back and miss
  A miss to a line in the write-back buffer sends its read only after the
  buffer entry leaves: at its WbAck, or when a snoop takes the data of an
  unsent entry. The miss is answered after its own fill.

Write-back and snoop
  Given in the snoop response table. The home node discards a WRITE_BACK that
  arrives after a snoop took the line.

Eviction and load hit
  A load that read the line before its eviction is answered with the old data,
  no later than the cycle of the line's release.

Error response and merged loads
  Every load merged into the entry and the pending store, if any, are answered
  ERROR. Nothing is installed and the CompAck is sent. A load of the line
  accepted after the error flit was accepted and before that CompAck is sent
  may also be answered ERROR. A load accepted later misses and is served by a
  new read.

AMO, LR, SC or CBO.ZERO and snoop
  A snoop that the cache performs before the operation's line is held goes
  first. It may invalidate or downgrade the line, and the operation then
  fetches it again with READ_UNIQUE. A snoop that finds the line locked waits
  until the new value is written and returns it (M, with data). A snoop never
  sees the old value after the operation has read it.

LR, snoop and SC
  A snoop to the reserved line that arrives within the hold-off waits for it
  to end, or for the next ordered request. If that request is an SC of the
  line, the SC succeeds and the snoop then sees its value. A snoop performed
  between the LR and the SC that invalidates or downgrades the line (SNP_UNIQUE
  on any copy, SNP_SHARED on E or M) clears the reservation, and the SC fails
  with ``data`` 1 and writes nothing.

AMO and fill to one line
  The operation's own fill, tracked or untracked, locks the line in the pass
  that installs it. An untracked fill for a line that is locked, or held in E
  or M, is dropped, and a fill never evicts a locked line. A load fill that
  grants S leaves the operation waiting, as for a STORE, until its
  READ_UNIQUE is answered.

AMO and load to one word
  As for a STORE: a load may return the old or the new value under the rule
  for a load and a store to one word, with the AMO accepted when its request
  was accepted and answered DONE when its answer is given.

Ordered requests and stores
  An AMO, LR, SC or CBO is performed after every older STORE and before every
  younger one (see Order, retry and answers). A CBO therefore acts on every
  older store, whose data reach the home node through its WRITE_BACK or
  WRITE_CLEAN, and on no younger store. A STORE on port 1 in the cycle of an
  ordered request on port 0 is answered RETRY.

CBO and snoop to one line
  Their passes are serialized in the cache and the order is free. If the snoop
  goes first, the CBO finds the state the snoop left (for example CBO.FLUSH
  after SNP_UNIQUE finds the line absent and sends only its CMO). If the CBO
  goes first, the snoop finds the state of the table above. A snoop that meets
  the WRITE_CLEAN of a CBO.CLEAN in the write-back buffer takes its data (see
  the snoop table), and the home node discards the WRITE_CLEAN if it arrives
  after the snoop. CBO.CLEAN, CBO.FLUSH and CBO.INVAL do not lock their line.

CBO and pending miss to one line
  An ordered request is answered RETRY while the pending store miss is
  outstanding. A CBO.ZERO, AMO or LR whose line has a load miss or a prefetch
  outstanding waits for that fill as a STORE does, then is performed on the
  line installed by its own READ_UNIQUE or by that fill if it granted E. Loads
  of the line follow the rule for a load and a store to one word, with
  CBO.ZERO taken as a store to all eight words. A CBO.CLEAN, CBO.FLUSH or
  CBO.INVAL whose line has a read outstanding (a load miss, a prefetch or an
  RFO) waits until that read's CompAck is sent and then acts on the line as
  the fill left it. A miss to the line while such a CBO is outstanding sends
  its read only after the CmoAck.

CBO and eviction
  A CBO.FLUSH or CBO.INVAL whose line was evicted dirty and is still in the
  write-back buffer sends its CMO only after that WRITE_BACK's WbAck.

Two ordered requests
  They are performed one at a time in store order. The second is answered
  RETRY while the first is outstanding.

Errors at the ports
===================

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Event
     - What is seen
   * - single-bit data error on a load
     - DONE with corrected data in t+6. The word is scrubbed (written back
       corrected) through the maintenance lane.
   * - uncorrectable word in a clean line
     - no answer from that pass. The line is invalidated (with a release) and
       the load replays, misses and is answered from the refetched line.
   * - uncorrectable or poisoned word in a dirty line, or a word installed
       poisoned
     - ERROR on the load. The word stays poisoned, and write-back and snoop
       data carry its poison bit.
   * - partial store, correctable word
     - RETRY. The word is scrubbed, so the resent store finds it clean.
   * - partial store that waits on a fill, correctable word in the fill
       buffer
     - performed on the corrected word, which is installed with good check
       bits
   * - partial store, uncorrectable word
     - performed, and the word stays poisoned
   * - full store, poisoned word
     - performed, and the poison is cleared
   * - tag or state parity error
     - the access replays while the maintenance lane repairs the way. A way
       with a good state that reads clean is invalidated. Parity cannot show
       which state bit flipped (an E line with a flipped check bit reads like
       an M line with a flipped dirty bit), so a way whose state fails its
       parity and reads valid or dirty is written back (WRITE_BACK) and
       invalidated, even when it reads S or E. Until the WbAck a snoop finds
       it in the write-back buffer and gets its data. There are two
       exceptions, where the way is invalidated (with a release) and not
       written back. The first is the line of a CBO.CLEAN, CBO.FLUSH or
       CBO.INVAL whose pass is done and whose CmoAck has not arrived, because
       the pass left that way clean or invalid. The second is a line with a
       read of this cache outstanding (a load or store miss, an RFO, a
       prefetch, an untracked read or a READ_L2, sent or still waiting to be
       sent) whose fill has not yet been installed. The cache reads only lines
       that it does not hold in E or M, so that way is clean. For example, a
       line in S whose READ_UNIQUE for a store is outstanding is dropped, and
       the Data response then installs the line with the store. Once the fill
       has been installed, the write-back waits for its CompAck.
   * - tag parity error on a dirty line
     - the way becomes *lost*: never a victim, and every access or snoop whose
       tag is within one bit of the stored tag is answered ERROR (snoop data
       poisoned), until software releases the way (LOST_RELEASE). Every lost
       way gives a lost-way record and sets IRQ_STATUS.FATAL. The cache lists
       up to four lost ways in its lost-way table, which LOST_COUNT counts. A
       way lost while the table is full is marked and reported all the same,
       but LOST_COUNT stays at 4.
   * - state parity error on a lost way
     - the way stays lost and nothing is written back. A way that the table
       lists gives no new lost-way record, a way outside it gives one again.
       Once a way has been lost with the table full, a way whose bad state
       reads invalid with only the lost bit set is kept lost as well, because
       it reads the same as a lost way whose dirty bit flipped.
   * - error in a Data response
     - ERROR to every load and store waiting on it, nothing installed. If the
       cache still holds the line in S (the READ_UNIQUE of an upgrade), that
       copy is invalidated and released, because the home node records the
       cache as not holding the line (obligation 12).
   * - poisoned word in a Data response
     - installed poisoned, ERROR on loads of those words only
   * - parity error in an MSHR entry
     - the entry takes no more loads. When the line's Data response arrives,
       every load merged into the entry and the pending store, if it waits on
       the entry, are answered ERROR, nothing is installed and the CompAck is
       sent. A later load of the line is served by a new read.
   * - parity error in a retry-queue entry
     - found when the entry leaves the queue. Its operation is answered ERROR
       on its own port and has no other effect (below).
   * - response missing for WD_LIMIT cycles
     - answered as an error response by the watchdog (below)
   * - AMO, LR, or SC whose reservation holds, with an uncorrectable or
       poisoned word
     - ERROR. Nothing is written, an LR sets no reservation and the SC's
       reservation is cleared. The word keeps its error, also in a clean
       line, which is not invalidated. An SC that fails reads no word and is
       answered DONE with ``data`` 1 whatever its word holds.
   * - AMO, LR or SC whose word has a single-bit error
     - the corrected value is the old value. An AMO or successful SC writes
       its new word with correct check bits, and after an LR the word is
       scrubbed.
   * - error in the Data response of an AMO, LR or CBO.ZERO
     - ERROR, nothing written, no reservation. When the error answers the
       untracked read of one that waits in the retry queue, it may instead
       send a new READ_UNIQUE from an MSHR entry and be performed (see Atomic
       memory operations).
   * - AMO, LR, SC or CBO near a lost way
     - ERROR in t+5, with no effect, as for a STORE
   * - tag or state parity error in the set of an AMO, LR, SC or CBO
     - RETRY, as for a STORE. A parity error or a lost way that appears after
       the line was held is found by the operation's own pass, and it is
       answered RETRY with nothing written.
   * - CmoAck with ``error``
     - ERROR on the CBO. Its effect on the local copy has been made.
   * - WbAck or L2Ack with ``error``
     - an error-response record and IRQ_STATUS.ERROR_RESPONSE, and nothing
       else. The write-back's data are not sent again, a CBO is answered by
       its CmoAck alone, and a later demand of a line whose READ_L2 failed is
       served normally.
   * - parity error in the retry-queue entry of the line request of an AMO,
       LR or CBO.ZERO
     - ERROR, with no effect, as for any operation whose retry-queue entry
       fails parity

Every error event is logged as a record in the error-record queue and counted
per class (see Registers), and raises its IRQ_STATUS cause.

Records of data words
---------------------

A word is checked wherever it is decoded: when a load, a partial store or the
atomic sequencer reads it from its bank, when the fill buffer returns it to a
merged load, and when the write-back buffer or the snoop unit sends it on the
link. Each such word with a nonzero syndrome gives a record as follows. A
partial store that waits on a fill also reads its old word as it merges into
the line in the fill buffer. There only a corrected word gives a record. An
uncorrectable or poisoned old word stays poisoned, as in a bank, and is logged
where it is next read.

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - Word
     - Class, unit
     - When
   * - correctable, read from a bank
     - 0, the reader
     - once. A read of a word that is already waiting for its scrub logs
       nothing.
   * - uncorrectable, read from a bank of a clean line by a load or partial
       store
     - 2, the reader
     - once, as the line is invalidated
   * - uncorrectable or poisoned, read from a bank otherwise (dirty line,
       poisoned word, or a read by the sequencer)
     - 1, the reader
     - at every read
   * - returned by the fill buffer to a merged load, corrected
     - 0, 12
     - at every return
   * - returned by the fill buffer to a merged load and answered ERROR
     - 1, 12
     - at every return
   * - read by a partial store that merges into the fill buffer, corrected
     - 0, 12
     - once, as the store merges. The merged word is installed with good
       check bits, so no later read logs it.
   * - sent corrected in a write-back or in snoop data
     - 0, 9 or 10
     - at every beat sent, for the first corrected word of the beat
   * - sent poisoned in a write-back or in snoop data
     - 10, 9 or 10
     - at every beat sent

The readers of the banks are the load lanes (units 0 to 2), the store lanes
(3 and 4, for partial stores) and the atomic sequencer (5, which reads through
the maintenance lane). A bank record holds the word's address, the set and way
of its line, the syndrome and the line's dirty bit. A record of unit 12, or a
class 0 record of unit 9 or 10, holds the word's address, the set of its line
and the syndrome, with way and DIRTY at 0. Its info field holds the ID of the
Data response, write-back or snoop that carries the word. A class 10 record
holds the address of the first poisoned word of the beat and the write-back or
snoop ID in info, with set, way, syndrome and DIRTY at 0. A fill whose whole
line is answered ERROR (an error response, a lost way near the line or a
failed MSHR entry) logs no word records, only the record of that error.

For example, a line fetched by three loads that merge into one MSHR entry,
where the word of two of them arrives with a single-bit error, logs two
records of class 0 from unit 12 and answers both loads with the corrected
word. The line is installed with the error, and the first later load of that
word logs a class 0 record of its lane and has the word scrubbed.

Poisoned words
--------------

A word is stored poisoned as the SECDED code word of its data with check bits
6 to 0 inverted, so it reads with syndrome ``8'h7F``. The data bits are kept.
Check bit *i* is bit 64+*i* of the 72-bit code word, and the check matrix
is the Hsiao code of the SECDED unit (data column *j* is the *j*-th weight-3
byte in ascending order for *j* below 56, then ``8'h1F`` rotated left by
*j*-56). Only the syndrome ``8'h7F`` reads as poisoned.

``8'h7F`` has odd weight and is no column of the matrix, so a poisoned word is
at least three bit flips from every code word. A poisoned word that takes one
more flip is therefore never corrected, and neither is one that takes the two
flips of a DOUBLE injection (bits 0 and 1, syndrome ``8'h73``), though other
pairs of flips can be. Such a word reads as uncorrectable and follows the rows
above. In a
dirty line the load is answered ERROR and write-back and snoop data carry the
poison bit. In a clean line the line is invalidated and refetched. A clean
line holds what the home node holds, poison included, so the refetched word
is installed poisoned and the load is answered ERROR. For example, when a word
that the home node sends poisoned into a line in E takes a single injected
flip as it is written to its bank, its first load logs a record of class 2
(uncorrectable, clean), and the load is answered ERROR from the refetched line
with a record of class 1.

We do not decode the 72 single-flip neighbours of ``8'h7F`` as poisoned,
because each of them is also the syndrome of some two-bit error of a good word,
and such a word in a clean line must be refetched rather than answered ERROR.

Retry-queue parity
------------------

Only LOAD and STORE operations wait in the retry queue. A load whose entry
fails its check is answered ERROR on its own port, with ``data`` not defined,
in the slot where it would otherwise have been answered from its retried pass.
It reads no tag or bank and sends no request. A STORE waiting in the queue is
the pending store miss, so its entry failing the check ends the pending store
miss with ERROR, as an error response from the home node would. The store is
not performed and sends nothing. The store-port rules of Stores are unchanged:
stores that were answered RETRY while the pending store miss was outstanding
have put the cache in the retry state, and the core resends them starting with
the oldest, with ``restart`` set. The record is of class retry-queue parity
from unit 7.

Watchdog
--------

The watchdog times every read ID (0 to 55) from the cycle its header is sent
until the first flit of its response is taken. An ID that has waited
WD_LIMIT cycles is offered for retirement at the latest 57 cycles later. If
another retirement is still waiting at that moment, the ID is offered on the
next visit of the scan, 56 cycles on. WD_LIMIT 0 turns the watchdog off.

A retirement acts as an error response from the home node for that ID (Data,
L2Ack or CmoAck as its request asked). Every load merged into the ID's entry
and the pending store, if it waits on the ID, are answered ERROR and nothing is
installed. No CompAck is sent for it. A watchdog record is logged with the
line as its address and the ID as its info, and IRQ_STATUS.WATCHDOG is set. No
error-response record is logged for a retirement. The ID is then quarantined
(its bit in WD_QUARANTINE_LO or WD_QUARANTINE_HI reads 1) and no request uses
it.

While a retirement is offered, ``rsp_ready_o`` is held low. The exception is a
Data response whose beat 1 is still due: the channel stays open until that
beat has been taken, and the retirement waits. A response flit is therefore
never taken in the cycle of a retirement, and the ID being retired cannot be
answered in between.

A response that arrives for a quarantined ID is the late one. It is taken off
the channel and discarded, with no install, no answer to any load and no
change of state. For a late Data response the CompAck is still sent, after its
second beat. A late response with ``error`` set is logged as an error-response
record like any other. The ID then leaves quarantine and can be used again.
Writing the ID to WD_RELEASE also takes it out of quarantine, for a home node
that will never answer. A response that arrives for an ID after its release is
outside the home node's obligations.

A release takes effect two cycles after the access phase of its write. When
the access phase is in cycle A, a response flit for the ID taken in cycle A+2
or earlier arrived before the release, and one taken from A+3 on arrived
after it. A late response that arrived before the release is handled exactly
as above, even while its flits still wait in the cache (for example behind
the CompAck of an earlier late Data that the request channel holds back). The
release then has no effect of its own. A late Data still gets its CompAck,
and its ID is used for no new request until that CompAck has been sent.

Repair passes and fills
-----------------------

A tag or state parity error is repaired by one pass of the error unit through
the maintenance lane, and accesses to the set replay until then, fill passes
included. From the cycle the error unit asks for a pass to a set (a repair,
or a scrub), no fill pass to that set enters the lane until the error unit's
pass has entered. Only snoops go ahead of it. A repair therefore waits at most
for the one pass or line move that already holds its set, for stores in
flight to the set, and for snoops, and a stream of fills to the set cannot
hold it off.

Reset
=====

There is one clock domain, so reset acts on the whole block. While ``rst_ni``
is low, every valid and ready output, ``snp_credit_o``, ``rel_valid_o`` and
``irq_o`` are low, and no port accepts a transfer. APB is not accessed during
reset. Reset clears every control flop, the valid bits of all tags, every queue
and buffer, the MSHR file, the header credit count, the retry state, the
atomic sequencer with its line lock, hold-off and reservation, the counters
and the registers (to the reset values in the register table). The
data banks are not cleared. Transactions in flight are abandoned (an AMO, LR, SC or
CBO in flight is never answered and may or may not have written), and the home
node must be reset with the cache (obligation 13). Resetting the cache alone
while the home node keeps its state is not supported.

The first cycle after reset is the cycle that begins with the first rising edge
at which ``rst_ni`` is high. In it a load or store may already be presented,
and it is accepted when ready is high, possibly in that cycle. Every line is
invalid, so a load misses, and its read waits for the first header credit. The
initial snoop credits are granted from then on. An APB access may start in the
first cycle after reset.

Registers
=========

The registers sit on APB4 with 12 address bits and 32 data bits, and the
interrupt is one level output.

==================  ====  =====  ======================================================
Signal              Dir   Width  Meaning
==================  ====  =====  ======================================================
``psel_i``          in    1      select
``penable_i``       in    1      access phase
``pwrite_i``        in    1      write when high
``paddr_i``         in    12     byte offset of the register
``pwdata_i``        in    32     write data
``pstrb_i``         in    4      byte enables of a write
``pprot_i``         in    3      ignored
``pready_o``        out   1      high in every cycle after reset
``prdata_o``        out   32     read data
``pslverr_o``       out   1      error response, for an unmapped offset only
``irq_o``           out   1      interrupt, high while an enabled cause is set
==================  ====  =====  ======================================================

Every access completes with no wait state. A read returns the value the
register had in the setup phase of the access, so a read of IRQ_STATUS can
return 0 in an access phase in which ``irq_o`` is already high. An access to
an unmapped offset is answered with ``pslverr_o`` and reads 0. Writes to
read-only registers are ignored without an error. A write changes only the bytes
whose ``pstrb_i`` bit is set, and ``pprot_i`` is ignored. Fields not listed
read 0 and ignore writes. Most fields sit in byte 0, so a write with
``pstrb_i[0]`` clear leaves them unchanged, PF_CTRL.DISTANCE follows
``pstrb_i[1]`` and PF_CTRL.ENGINE ``pstrb_i[2]``. In particular CNT_CLEAR, INJ_CTRL,
WD_RELEASE and LOST_RELEASE do nothing without ``pstrb_i[0]``, and
LOST_RELEASE takes way 0 when ``pstrb_i[1]`` is clear. A release of way 12
to 15, or of a way that is not lost, changes nothing. LR_HOLDOFF and
WD_LIMIT span bytes 0 and 1, and each byte follows its own strobe.

=======  ================  ======  ============================  =====================================================
Offset   Name              Access  Reset                         Fields
=======  ================  ======  ============================  =====================================================
0x000    ID                RO      0x4D4C3144                    block identifier
0x004    MODE              RW      3                             [1:0] miss mode: 0 standard, 1 Homeless,
                                                                 2 Homeless-D2P, 3 reclaim
0x008    WATERMARK         RW      floor(0.7 x MSHR_ENTRIES)     [4:0] largest busy-entry count after a
                                   (11 with 16 entries)          prefetch-class allocation. A larger value
                                                                 is stored as MSHR_ENTRIES.
0x00C    PF_CTRL           RW      0x2001                        [0] ENABLE, prefetcher enable (reset 1).
                                                                 [13:8] DISTANCE, strides prefetched ahead
                                                                 of a trigger (reset 32).
                                                                 [17:16] ENGINE, 0 stride (reset), 1 delta,
                                                                 2 both, 3 stored as 2. See Prefetcher.
0x010    LR_HOLDOFF        RW      64                            [15:0] cycles snoops to a reserved line are held
                                                                 after LR
0x014    WD_LIMIT          RW      1024                          [15:0] cycles before a missing response is retired
0x018    IRQ_STATUS        W1C     0                             interrupt causes, below. Writing 1 clears a bit.
0x01C    IRQ_ENABLE        RW      0                             one enable per IRQ_STATUS bit
0x020    INJ_CTRL          RW      0                             error injection, below
0x024    CNT_CLEAR         WO      0                             [0] write 1 to clear every counter. Reads 0.
0x100    counters          RO      0                             counter *n* at 0x100 + 4n, 32 bits, wrapping
0x200    ERR_INFO          RO      0                             oldest error record, below
0x204    ERR_ADDR_LO       RO      0                             its address bits 31:0
0x208    ERR_ADDR_HI       RO      0                             [15:0] address bits 47:32, [21:16] info. A read
                                                                 removes the record from the queue.
0x20C    ERR_LEVEL         RO      0                             number of records queued (0 to 8)
0x210    WD_RELEASE        WO      0                             [5:0] write an ID to release it from quarantine
0x214    LOST_RELEASE      RW      0                             write [5:0] set, [11:8] way to release a lost way.
                                                                 Reads [31] while the release is in progress.
0x218    WD_QUARANTINE_LO  RO      0                             quarantined read IDs 31 to 0, one bit each
0x21C    WD_QUARANTINE_HI  RO      0                             quarantined read IDs 55 to 32
0x220    LOST_COUNT        RO      0                             number of lost ways in the lost-way table (0 to 4)
0x240    error counters    RO      0                             count of class *n* at 0x240 + 4n, 32 bits,
                                                                 cleared with the other counters by CNT_CLEAR
=======  ================  ======  ============================  =====================================================

``irq_o`` is high while any bit is set in both IRQ_STATUS and IRQ_ENABLE. A
cause that occurs in the same cycle as a write clearing it stays set.

===  ===============  =============================================================
Bit  IRQ_STATUS       Set when
===  ===============  =============================================================
0    INJ_DONE         an armed injection was applied
1    CORRECTABLE      a record of class CORRECTABLE was logged
2    UNCORRECTABLE    a record of class UNCORRECTABLE, UE_CLEAN or POISON_OUT
3    PARITY           a record of a parity class (tag, state, MSHR, retry queue)
4    FATAL            a way was marked lost
5    WATCHDOG         a response was retired by the watchdog
6    ERROR_RESPONSE   the home node answered with an error
===  ===============  =============================================================

An error record holds the class, the unit that saw the error, the address, set
and way, the syndrome and the line's dirty bit. The queue holds eight records.
When it is full a new record is dropped and the overflow flag is set until the
next record is read. At most one record enters the queue in a cycle. When
events of one cycle give several records, the first of them in this order is
kept: lost way, watchdog, error response, MSHR parity, retry-queue parity, tag
or state parity (units 0 to 5), bank words (units 0 to 5), poison sent out
(units 9 and 10), fill-buffer words (load ports 0 to 2, then the store
merge), and corrected words sent out (units 9 and 10). The others are dropped
as when the queue is full, but every event is counted. A record that is kept
is already queued, and counted in ERR_LEVEL, for a read whose setup phase is in
cycle t+2, where t is the cycle of the port event that shows its error: the
load or store answer, or the link flit sent or taken that carries the error,
the poisoned word or the corrected word.

=======  ============  =================================================================
Bits     ERR_INFO      Meaning
=======  ============  =================================================================
0        VALID         a record is present, and the other fields describe it
1        OVERFLOW      a record was dropped since the last read
5:2      CLASS         0 correctable, 1 uncorrectable (kept), 2 uncorrectable (clean,
                       refetched), 3 tag parity, 4 state parity, 5 MSHR parity, 6
                       retry-queue parity, 7 lost way, 8 error response, 9 watchdog, 10
                       poison sent out
9:6      UNIT          0 to 2 load lanes, 3 and 4 store lanes, 5 maintenance lane, 6
                       MSHR file, 7 retry queue, 8 link, 9 write-back buffer, 10 snoop,
                       11 watchdog, 12 fill buffer
13:10    WAY           way of the line
19:14    SET           set of the line
27:20    SYNDROME      SECDED syndrome of a data error
28       DIRTY         the line was dirty
=======  ============  =================================================================

The info field of ERR_ADDR_HI holds the transaction ID of an error response or
a watchdog record, the index of an MSHR entry, and the position of a
retry-queue entry in its queue (0 is the oldest). An MSHR record carries the
line the entry held when its check failed, even when the entry is freed and
used again before the record is logged. An MSHR or retry-queue record has
set, way, syndrome and DIRTY at 0, and its address has offset 0. A tag or
state parity record holds the set and the lowest way of the set whose check
failed, with address, syndrome and DIRTY at 0. It has the tag parity class
when any of those ways has a bad tag. Each failing
MSHR entry is recorded once, however often it is read. The record is read as
ERR_INFO, ERR_ADDR_LO, then ERR_ADDR_HI, which removes it.

INJ_CTRL arms one injection into the chosen target. When it is applied, ARM
clears and IRQ_STATUS.INJ_DONE is set. A write that arms a new injection
replaces an armed one that was not applied yet.

======  ===========  ===================================================================
Bits    Field        Meaning
======  ===========  ===================================================================
0       ARM          write 1 to arm. Reads 1 until the injection is applied.
2:1     TARGET       0 a data bank, 1 any tag write, 2 any state write, 3 the queue
                     chosen by QUEUE
5:3     BANK         data bank for TARGET 0, word of the line (0 to 7) for the
                     fill buffer and the write-back buffer
6       DOUBLE       flip two bits instead of one
9:8     QUEUE        for TARGET 3: 0 an MSHR entry, 1 a retry-queue entry, 2 a word
                     in the fill buffer, 3 a word in the write-back buffer
======  ===========  ===================================================================

QUEUE sits in byte 1 and follows ``pstrb_i[1]``, but a write of INJ_CTRL with
``pstrb_i[0]`` clear changes no field, QUEUE included. The flip lands as
follows. Data words are flipped in bit 0 of their 72-bit code word, or bits 0
and 1 with DOUBLE. A flip of a poisoned word leaves it uncorrectable (see
Poisoned words).

.. list-table::
   :header-rows: 1
   :widths: 18 30 32 20

   * - Target
     - Where the flip lands
     - What is seen
     - Record
   * - data bank
     - the next write into bank BANK (store, fill, scrub)
     - the word reads as a data error (Errors at the ports)
     - of the unit that reads the word
   * - tag, state
     - the next tag or state write
     - the access replays and the way is repaired, or the way is lost
     - tag or state parity, lost way
   * - MSHR entry
     - the check of the lowest-numbered busy entry whose Data response has
       not begun to arrive. The check then fails until the entry is freed.
       The injection waits while no entry qualifies, so with one miss
       outstanding it lands on that miss. If a demand reclaims the entry in
       the cycle the flip lands, the flip stays with the entry and the
       demand's miss fails.
     - the entry's loads and pending store are answered ERROR at its Data
       response and nothing is installed
     - MSHR parity, unit 6, address the entry's line, info the entry's index
   * - retry-queue entry
     - the check bit of the next entry pushed into the retry queue (the first
       one in port order when several are pushed in one cycle)
     - its operation is answered ERROR when it leaves the queue
     - retry-queue parity, unit 7, address the line, info the entry's
       position in the queue when it left (0 is the oldest)
   * - fill-buffer word
     - word BANK of the next Data beat written into the fill buffer that
       carries that word (beat 0 holds words 0 to 3). A response with
       ``error`` set writes nothing and leaves the injection armed.
     - merged loads of the word get corrected data (single) or ERROR (double).
       The line installs with the flipped word, which then reads as a data
       error of the array.
     - class 0 (single) or 1 (double) from unit 12 for each merged load of the
       word, then the record of the unit that reads the installed word. A
       partial store that merges into the word after a single flip gives one
       class 0 record from unit 12 instead of the later one.
   * - write-back-buffer word
     - word BANK of the next line read into the write-back buffer
     - single: the word is corrected when sent, and the WRITE_BACK and snoop
       data are right. Double: the word is sent poisoned.
     - double: poison sent out, unit 9 (or 10 when a snoop takes the data).
       Single: class 0 from the same unit.

DOUBLE has no effect for the MSHR and retry-queue targets, whose check bit is
inverted once. We keep it that way because a parity check cannot see two flips,
and two flips in an entry's fields would change its line or operation with no
error seen, which tests nothing but silent corruption. The injected entry's fields
are left intact, so its record carries its true line. An MSHR entry fails its
check from the first cycle in which it is not being written, normally the
cycle after the injection.

The counters count events of the cache. Several events can occur in one cycle
and all are counted. The counters are cleared by reset and by CNT_CLEAR. A read
whose access phase is in cycle A returns the events of the cycles up to A-3.
For CNT_MSHR_FULL the event's cycle is each cycle in which every entry is busy,
and for CNT_PF_LATE it is the cycle after the first Data beat. A CNT_CLEAR
whose access phase is in cycle C drops the events up to cycle C-1, and events
from cycle C on are counted.

=====  =====================  ===================================================================
Index  Name (``counter_e``)   Counts
=====  =====================  ===================================================================
0      CNT_MSHR_FULL          cycles in which every MSHR entry is busy. The entry of a load
                              accepted in t that misses without a replay is busy from t+4
1      CNT_UNTRACKED          untracked read headers sent (prefetch-class and demand)
2      CNT_L2_ONLY            READ_L2 headers sent
3      CNT_RECLAIM            prefetch entries reclaimed by a demand
4      CNT_D2P                demands that issued a READ_L2 (mode 2) or untracked read (mode 3)
5      CNT_PF_USEFUL          first load hits on lines installed by a prefetch (the line's
                              prefetch bit is then cleared)
6      CNT_PF_LATE            prefetch fills whose line a demand asked for while the
                              prefetch was outstanding (prefetch history table, 16 entries)
7      CNT_RQ_RETRY           RETRY answers because the retry queue was full
8      CNT_PF_DROP            prefetch-class misses that ended without sending a request, RFOs
                              that found no miss port left, and prefetch lines that found the
                              prefetch queue full, each drop counted once
9      CNT_LD_HIT             load passes answered from a hit
10     CNT_LD_MISS            load passes that missed and went to the MSHR file
11     CNT_ST_HIT             STORE passes performed as hits
12     CNT_ST_MISS            STORE passes that missed and went to the MSHR file
13     CNT_PF_TRAIN_DROP      training loads dropped because the training queue was full
14     CNT_PF_STALE           prefetch lines dropped after waiting 64 cycles at the queue head
15     CNT_PF_ISSUE           prefetch lines taken into a load lane
16     CNT_PF_FORCED          forced prefetch cycles, used or not
17     CNT_PF_STRIDE_LINES    lines offered to the prefetch queue by the stride engine
18     CNT_PF_DELTA_LINES     lines offered to the prefetch queue by the delta engine
=====  =====================  ===================================================================
