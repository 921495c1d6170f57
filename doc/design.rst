Juneau-LPM design
=================

Juneau-LPM follows the lookup scheme of "A Time Efficient Algorithm Based on
Bloom Filters for Longest Prefix Matching in IP Lookups" (Section IV): a
table indexed by the leading address bits tells which prefix lengths are
present, a Bloom filter is queried at those lengths, and hash tables are
probed longest first. We widen the paper's first-byte table to the top 16
bits, use one blocked Bloom filter shared by every length and both families
instead of twelve, and hold every route in one two-choice cuckoo hash table.
The filter's counting counters live in external memory and belong to the
update engine, as in the paper's Section IV-B. Field layouts and the
externally visible rules are in interface.rst; this document explains how
the block is built.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - job
   * - ``jl_req``
     - intake, reorder-slot allocation up to ``LKP_LIMIT`` lookups in
       flight, probe-work credits, index address, filter hashes for every
       candidate length, the same-lookup compare, held intake cycles for the
       engine
   * - ``jl_idx``
     - the four index RAMs (IPv4 and IPv6, even and odd /16), SECDED
       correction, and the engine's walk port
   * - ``jl_bf``
     - the query stream of the queried lengths over 32 lanes, query issue,
       32 filter banks with coalescing queues, reassembly of each lookup's
       positive lengths in order, parity reports
   * - ``jl_prb``
     - lookup context by reorder slot, two probe lanes, 8 hash-table banks of
       four way RAMs, entry correction and compare, and the engine's bucket
       port
   * - ``jl_rob``
     - 128-slot result store and in-order release
   * - ``jl_upd``
     - commands, counter memory, cuckoo placement, index walks, fence and
       initialisation
   * - ``jl_csr``
     - registers, seeds, statistics, error log and interrupt

Shared modules: ``jl_ram_sp`` (single-port RAM wrapper), ``jl_fifo``,
``jl_skid``, ``jl_rst_sync``, ``jl_h3`` (one H3 hash), ``jl_secded_enc`` and
``jl_secded_dec``. Every width, field position and code is a localparam in
``rtl/include/jl_defs.vh``, except the update engine's sequencer states, which
are in ``rtl/include/jl_upd_states.vh``.

Lookup path
-----------

A request is accepted when lookups are enabled, fewer than ``LKP_LIMIT``
lookups are in flight (accepted and not yet answered, at most the 128
reorder slots), the filter stage has query and entry credits, at
least 48 probe-work credits are free whatever the family, and the cycle is
not held for the engine. The slot is the request's sequence number
modulo 128, and the tag and family are written into ``jl_rob`` at
acceptance, so neither travels down the pipe.

The front end is fixed-latency and never stalls. The cycle after acceptance
``jl_req`` issues the index read, and ``JL_IDX_RD_LAT`` (3) cycles later
``jl_idx`` presents the corrected entry to ``jl_bf``. In the same cycles
``jl_req`` computes the filter part (hash bits 52:0) for all 48 candidate
lengths with one prefix-XOR network. H3 is linear, so the hash at length L
is a fixed term for (family, L) XOR the running XOR of the seed rows of the
set prefix bits among the first L. The seed matrix fixes the filter-bank
bits of most rows, so the bank of a candidate length depends only on the
family, the top 21 prefix bits kept by the length and the length (see "Bank
choice" under "Filter stage"), and
the network needs nothing special for that. The descriptor reaches ``jl_bf``
in the same cycle as the index result.

``jl_bf`` turns every queried length of the lookup into one query and
puts the queries of all lookups into one stream over 32 lanes, longest
length first within a lookup, so that a lookup with few lengths shares the
slots of a cycle with the next one. A lookup identical to the one before it
issues no query and takes that lookup's positive lengths. Each lane issues
its head to the head's bank, up to two a bank per cycle, one from the even
and one from the odd lanes. Each bank reads
one word a cycle, the read answers every queued query for that word, and
the bank hands the answers to reassembly one a cycle. A query is positive
when all six of its bits are set or the word's parity is bad. Reassembly
holds 64 entries of sixteen slots in arrival order and releases the
oldest lookup, and the one after it, once none of their slots is pending. A lookup with no positive length,
or with an uncorrectable index entry, goes straight to ``jl_rob``. The
section "Filter stage" below gives the details.

``jl_prb`` keeps the context of every lookup with positive lengths by
reorder slot. Lane 0 serves even slots and lane 1 odd slots. A lookup that
arrives at an idle lane goes straight to the lane's key stage, and otherwise
waits for the lane's age pick, which takes the oldest ready lookup. The lane
forms the key of the longest remaining positive length, hashes it in the
next cycle and loads its bank request, and a probe runs only when it gets
both of its banks in the same cycle. The eight entries are compared
with the key as they come out of the RAMs, next to the check of their
syndromes. A clean match ends the lookup. On a miss the lookup goes
straight back to the bank request with the key and hash of its next
positive length, which were prepared while the probe was in flight,
unless an older lookup of the lane is waiting, in which case it returns
to the ready set. When no length remains the short match from the index, or the default, is
the answer. A probe that found no clean match but read an uncorrectable
entry ends the lookup with the error kind. The section "Probe loop" below
gives the stages cycle by cycle.

``jl_rob`` takes up to four results a cycle, two from the filter stage
(one for an even and one for an odd slot) and one from each probe lane. It
fills in the family's default next hop and releases the head slot when it
is filled and the response channel is ready. A result for the head slot
goes to the output register in the cycle it arrives, so ``m_rsp_tvalid``
rises the next cycle, whether the result came from ``jl_bf`` or from a
probe lane. The slot's credit returns to ``jl_req`` when the response is
accepted.

Probe-work credits
~~~~~~~~~~~~~~~~~~

A probe-work credit stands for one hash-table probe that a lookup may still
make. A lookup reserves 16 (IPv4) or 48 (IPv6) credits at acceptance, one
for every length it could probe, and each credit comes back as soon as it
is known that its length will not be probed, or when it is. Intake needs at
least 48 free credits whatever the family, as for the filter credits, and
reset leaves the whole pool free.

``jl_bf`` returns the surplus over the queried lengths (``reserved -
popcount(mask)``), one credit for each query that tests negative, and a
follower's queried count less its positive lengths at its release, all on
``bf_req_pcredit_ret``. The cycles are given under "Credits" in "Filter
stage". ``jl_prb`` returns one credit three cycles after each bank grant
and the positive lengths left unprobed three cycles after the lookup's
result, on ``prb_req_pcredit_ret``. A lookup thus holds a credit for every
queried length whose answer is still out and every positive length it has
not probed yet, and, until its surplus is back, for every length its index
entry does not list. A follower has no answers of its own, so it holds its
leader's queried count until it is released.

``jl_req`` adds both ports into its headroom in the cycle they arrive, and
takes them out of ``req_outstanding_q`` a cycle later through
``req_ret_q``. The headroom is ``PROBE_POOL - 48 - req_outstanding_q +
req_ret_q`` plus the two ports, and ``req_credit_ok_q`` registers whether it
still covers this cycle's reservation, so a credit on a port in cycle c
serves an acceptance in cycle c+1. Every register on this loop holds each
reservation a cycle longer, which costs about 32 credits of the pool at one
lookup a cycle with half of them IPv6. Both ports come from registers, and
the register part of the 14-bit sum forms while the 9-bit sum of the ports
settles. In the synthesis of ``jl_req`` alone with the port budgets (the
synthesis step of ``make pnr-unit UNIT=jl_req``, ideal clocks without
buffering), the path from the ports to ``req_credit_ok_q`` has 166 ps of
slack. With the ports through ``req_ret_q`` first, the worst path into that
register had 4 ps, from ``csr_lkp_enable``. The ports carry at most 127 + 255 credits a cycle, and
every return belongs to a lookup that reserved it at least six cycles
before, so ``req_outstanding_q`` never goes below zero however many
sources inside ``jl_bf`` share the 7-bit port and its carry.

For example, an IPv6 lookup accepted in cycle a whose index entry lists 20
lengths, one of them positive, gives back 28 credits for an acceptance in
a+7, 19 for its negative answers from a+11 on when the filter stage is
idle, and the last one with its probe.

The pool bounds the probing that can be ahead of a lookup. Take a lookup X,
IPv6 and positive at all 48 lengths, accepted in cycle a among lookups like
it with 128 in flight (``LKP_LIMIT`` at 128), as in ``t_eq4_bound``. X is
accepted only with 48 credits free, so the older lookups hold at most
``PROBE_POOL - 48`` credits in cycle a (credits on the ports and in
``req_ret_q`` are already free). A lookup probes only a length whose credit
it still holds and never gets a credit back, so the older lookups make at
most ``PROBE_POOL - 48`` probes after a, and have at most that many
positive answers still to pass reassembly. The new accounting only makes a
lookup hold fewer credits for the same work, so the same pool admits more
lookups but no more probing. Younger lookups reach ``jl_prb`` after X,
because the filter stage releases in order. In X's lane the pick takes the
oldest ready slot, the bypass is used only when the pick has no winner, the
request register goes to the oldest candidate and the stages ahead of it
give way to an older lookup (see "Request and retry"), and at the banks the older of the two lane requests
goes first. So in every cycle
in which X's next probe waits, an older probe is granted, or the engine
takes a bank ahead of both lanes, which it does at most once in 17 cycles
(after ``JL_HOLD_WAIT``). With the probe lanes at their worst rate, one
probe a cycle for both lanes together because every pair of requests
overlaps, the time from acceptance to X's result entering ``jl_rob`` is at
most the sum below, with P for ``PROBE_POOL``.

.. list-table::
   :header-rows: 1

   * - term
     - cycles
     - at P = 512
   * - acceptance to ``jl_prb`` with nothing ahead (front end 4, filter
       stage 6)
     - 10
     - 10
   * - older positive answers through the four positive ports of
       reassembly, four a cycle
     - (P - 48) / 4
     - 116
   * - X's own answers, at most six in one bank (two of lengths 21 to 64,
       see "Bank choice", and the four lengths 17 to 20), each waiting at
       most 32 cycles for a positive port when every bank holds a positive
       answer
     - 192
     - 192
   * - older probes, one a cycle, with the engine's cycles among them
     - (P - 48) x 17 / 16
     - 493
   * - X's probes, three cycles each (grant, read, decision)
     - 144
     - 144
   * - X's arrival to its first request through the pick, and each retry
       back through the pick
     - 5 + 47 x 4
     - 193
   * - the engine's cycles among X's grants
     - 3
     - 3
   * - total
     - 542 + (P - 48) x 21 / 16
     - 1,151

The terms add work that in fact overlaps (older lookups probe while later
ones pass the filter stage), so the sum is well above what a run gives:
``t_eq4_bound`` 205 (``make perf``) measured 449 cycles for IPv6 at 512,
``t_eq4_bound`` 209 (``make perf``, every key on one hash-table bank pair)
573 cycles, and ``t_eq4_bound`` 45 (``make test``), a stream of one
address positive at every length with ``LKP_LIMIT`` at 128, 404 cycles at
the reduced table size. At a pool of 512 the sum
is 1,151 cycles, over the bound. Taken as a serial sum it would allow a
pool of about 415, and the cases below lower that further.

The sum is not a proof in any case, because younger work can get ahead of
X without holding any of the credits counted above, and because some
terms are short. These cases are known:

* The positive ports of reassembly take answers in the order of a turning
  start bank, not by age, so a younger lookup's positive answer can be
  taken ahead of an older one.
* The issue stage orders the lane heads from the lane of the oldest query
  upward, not by age, so a younger query in a lane that drained early can
  reach a bank ahead of an older query in a lane that waited.
* With the bank choice every query of one /16 and length goes to one bank.
  With ``LKP_LIMIT`` at 128, 127 older lookups of X's /16 that query two of
  X's lengths each keep 254 queries in X's banks while holding only 254
  credits, which costs X about 270 cycles in the filter stage where the
  table counts 116, and the same credits can then delay X again as probes.
  A serial sum with this term holds the bound only up to a pool of about
  364.
* A lookup that has passed the pick can be sent back through it by an
  older lookup's displacement or give-way (see "Request and retry"), up
  to two cycles each without an older grant. The count of such restarts
  is bounded only by the older lookups' trips through the pick.
* The engine can take one of X's banks ahead of both lanes every 17 cycles
  while X probes, about 19 times rather than 3, and a probe that reads a
  corrected entry takes one more cycle, up to 48 for X.

None of these has shown in a run. Age order at the positive ports and the
issue stage, and a filter-stage term argued with the overlap
of the two phases, would close them. We keep the pool at 512, because the
cycle model loses rate at smaller pools (0.9916 lookups a cycle at 448 on
the public-shaped table with the bank choice), and list the gap as a known
issue.

Lookups in flight
~~~~~~~~~~~~~~~~~

``jl_req`` counts the lookups in flight in ``req_inflight_q``. The count
goes up at acceptance and down when ``jl_rob`` returns a slot, and intake is
open only while it is below ``LKP_LIMIT`` (reset value 24). ``jl_csr`` clamps
the register to 8 to 128 and registers the clamped value, which keeps the
compare on the way to ``s_lkp_tready`` between two flops. A write reaches
intake two cycles after it is performed. Because the compare is "less
than", a limit written below the count holds intake until enough responses
have left.

We limit the lookups in flight for the latency at full load. With a lookup
offered every cycle and the response channel always ready, the block takes
one lookup a cycle and releases one a cycle in order. Every cycle in which
the reorder head is not ready adds a lookup to the backlog, and only a cycle
in which intake is refused takes one away. With the 128 slots as the only
bound the backlog keeps growing, and the median latency becomes the running
maximum of the lookups' own latencies. ``t_perf_lookup`` 102 measured a
median of 27 cycles that way, with the 99th and 99.9th percentiles also at
27, against the target of 24. With at most N lookups in flight and one
leaving a cycle, a lookup spends about N cycles in the block, and a slow
lookup at the head refuses intake instead of lengthening the queue. The
limit thus trades rate for latency. Where the lookups' own latencies often
reach the limit, the median at full load sits one below it. At 24, ``t_perf_lookup`` 102 runs at 0.9998
lookups a cycle with a median of 23 cycles, and line 111 (the public-shaped
table at the reduced size) at 0.9979 with a median of 23. At 22 line 111
dropped to 0.989 lookups a cycle, and at 26 the medians were 25.

At full size the public-shaped table runs at 0.9285 (``make perf``,
``t_perf_lookup`` 207), with intake refused for probe-work credits in 10,516
of 215,400 cycles and at ``LKP_LIMIT`` in 4,884. We estimated the new
accounting and other limits and pools with a cycle model of the lookup
path. The model is a design estimate written for this purpose, not a make
target, and it is not in the repository. It holds the front end's four
cycles, the filter stage as described under "Filter stage" (pack, 32 lanes
of 16 rows, issue by lane parity with the room count a cycle late, 32 banks
that read and answer one query a cycle, 64 entries, in-order release of two
a cycle), the two probe lanes (bypass, pick of the oldest ready lookup,
retry, request register, bank grant with the older request first, three
cycles a probe), in-order release from ``jl_rob`` with the slot returned two
cycles after the response, and the three credit pools with the register
stages of their returns. Lookups are IPv4 or IPv6 with equal chance, as the
performance tests draw them. Their counts of queried lengths come from the
per-family histograms that the table builder prints for each full-size
table (the command of ``make queried-lengths``, seed 1, run for both
tables). Queries go to random banks, 0.3% of negative queries test
positive, and 85% of lookups times the family's share of routes above /16
match above /16 with one probe. Latency is counted as ``t_perf_lookup``
counts it, which is one cycle more than the count of interface.rst, because
the testbench scores a response half a cycle after its handshake. Against
the old accounting at 24 and 512 the model gives:

.. list-table::
   :header-rows: 1

   * - figure
     - measured (``make perf``)
     - model
   * - public-shaped table: lookups a cycle
     - 0.9285 (``t_perf_lookup`` 207)
     - 0.9234
   * - cycles refused for probe-work credits, per 200,000 lookups
     - 10,516
     - 10,557
   * - cycles refused at ``LKP_LIMIT``
     - 4,884
     - 6,039
   * - median, 99.9th percentile (cycles)
     - 23, 34
     - 23, 34
   * - first table: lookups a cycle, median, 99.9th percentile
     - 0.9998, 23, 25 (``t_perf_lookup`` 201)
     - 0.9997, 23, 25
   * - filter stage alone: public-shaped stream, 32-length run, 48-length
       run (in the model ``LKP_LIMIT`` 128 and a pool that never runs short)
     - 0.9941, 0.6817, 0.4577 (``unit/bf``)
     - 0.9959, 0.6892, 0.4621

The model refuses about a quarter more cycles at ``LKP_LIMIT`` than the
RTL, so its rates on the public-shaped table lean low by about 0.005. The
results below are for 200,000 lookups a run, with the new accounting as
given under "Credits" in "Filter stage" and ``jl_req`` counting the ports
at once, unless the row says otherwise. The setting is ``LKP_LIMIT`` and
``PROBE_POOL``.

.. list-table::
   :header-rows: 1

   * - setting
     - public: lookups a cycle
     - public: refused at limit / credits / filter
     - public: median, 99.9th
     - first: lookups a cycle
     - first: median, 99.9th
   * - old accounting, 24, 512
     - 0.9234
     - 6,039 / 10,557 / 0
     - 23, 34
     - 0.9997
     - 23, 25
   * - new accounting, ports through ``req_ret_q`` first, 24, 512
     - 0.9330
     - 13,259 / 1,038 / 58
     - 24, 36
     - 0.9998
     - 23, 25
   * - 24, 512
     - 0.9335
     - 13,827 / 285 / 136
     - 24, 35
     - 0.9996
     - 23, 25
   * - 26, 512
     - 0.9604
     - 7,616 / 381 / 248
     - 25, 36
     - 1.0000
     - 25, 25
   * - 28, 512
     - 0.9778
     - 3,701 / 493 / 349
     - 27, 36
     - 1.0000
     - 26, 26
   * - 32, 512
     - 0.9925
     - 500 / 556 / 455
     - 31, 38
     - 1.0000
     - 27, 27
   * - 24, 384
     - 0.9152
     - 4,714 / 13,806 / 0
     - 23, 34
     - not run
     - not run
   * - 24, 448
     - 0.9334
     - 11,463 / 2,789 / 10
     - 24, 34
     - not run
     - not run
   * - 24, 448, ports through ``req_ret_q`` first
     - 0.9293
     - 8,524 / 6,690 / 1
     - 23, 34
     - not run
     - not run
   * - 24, 640
     - 0.9332
     - 14,036 / 0 / 278
     - 24, 36
     - not run
     - not run
   * - 24, 512, two answers a bank a cycle
     - 0.9743
     - 5,070 / 163 / 49
     - 23, 33
     - not run
     - not run
   * - 26, 512, two answers a bank a cycle
     - 0.9887
     - 1,996 / 210 / 72
     - 25, 33
     - not run
     - not run
   * - 24, 512, a lookup's queries in distinct banks
     - 0.9955
     - 863 / 40 / 0
     - 23, 29
     - 1.0000
     - 22, 23
   * - 25, 512, a lookup's queries in distinct banks
     - 0.9976
     - 442 / 43 / 0
     - 24, 29
     - 1.0000
     - 23, 23
   * - 24, 448, a lookup's queries in distinct banks
     - 0.9916
     - 625 / 1,069 / 0
     - 22, 28
     - not run
     - not run

The new accounting all but ends the refusals for credits, but the refusals
at ``LKP_LIMIT`` take their place, and the public-shaped table stays near
0.933. Counting the ports at once in ``jl_req`` is worth little at 512 but
keeps a smaller pool from costing rate (0.9334 against 0.9293 at 448). A
higher limit buys rate only with latency, because the median stays one
below the limit: 0.9925 at 32 with a median of 31. No limit gives both 0.99
and a median of 24 on that table, and a pool above 512 gains nothing. What
holds the rate is the latency of the long lookups (13% query 46 lengths).
Their queries go to random banks, several of them to the same bank, and a
bank answers one a cycle, so such a lookup is several cycles slower than a
short one even on an idle stage, and at full load its queries also wait
behind other lookups'. With a lookup's queries in distinct banks (at most
two a bank for 48 lengths) the model meets both targets on both tables at
24: 0.9955 with a median of 23 and a 99.9th percentile of 29 on the
public-shaped table, and 1.0000 with 22 and 23 on the first. Two answers a
bank a cycle are not enough on their own (0.9743 at 24).

We therefore keep ``LKP_LIMIT`` at 24 and ``PROBE_POOL`` at 512. At 25 the
median on the public-shaped table would be 24, with no margin. The filter
stage must cut the bank contention among a lookup's own queries, for
example by choosing a query's bank from the family, the /16 and the length,
and its word from the full hash, which puts the lengths of one lookup in
different banks. "Bank choice" and "Sizing" under "Filter stage" describe
that choice and estimate its cost in false positives (the routes of one
/21 at one length share a bank). The counter layout does not change.

The tests of the 1,024-cycle bound (``t_eq4_bound`` and ``t_probe_pool``)
set ``LKP_LIMIT`` to 128, because the most work queues ahead of a lookup
when every slot is in use.

Probe loop
----------

Each lane is a loop of stages around its bank request. A lookup enters the
loop either straight from ``jl_bf`` (when the lane has nothing waiting for
the pick) or through the age pick, probes its longest remaining positive length, and on a miss goes
round again with the next length without passing the pick. Cycle numbers
below count from the cycle in which the lane's ``bf_prb0_valid`` or ``bf_prb1_valid`` is high.

.. list-table::
   :header-rows: 1

   * - stage
     - registers loaded at its end
     - work
   * - arrival (A)
     - context of the slot; key register (when bypassing)
     - longest positive length, prefix masked to it
   * - pick (P1, P2)
     - group winners; picked slot
     - oldest ready slot from the head, two registered levels
   * - key (K, picked lookups only)
     - key register
     - context read, key of the length ``top``
   * - hash (H)
     - request register, or the spare when it is busy
     - length code, H3 of the 72-bit key, banks A and B, one-hot banks
   * - request (Q)
     - read record and next key, on the grant
     - bank grant, RAM address and enable, key of the next length
   * - read (D)
     - decision record
     - read data, raw compare, syndromes, H3 of the next key
   * - decision (R)
     - fall-back result
     - hit, miss or error; result to ``jl_rob`` or retry into Q
   * - fall-back (F)
     - (none)
     - result of a corrected compare drives the result port

Context
~~~~~~~

A lane holds one context per slot of its parity, 64 in all. The context is
written when the lookup arrives and again at every probe that misses with
lengths left or reads an unclean entry, whether the lookup then stays in
the loop or returns to the ready set. A lookup anywhere between the pick
and the decision stage has therefore not probed since its context was last
written, and its context is current whenever it returns.

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - written
   * - ``active``
     - 1
     - set on arrival, cleared at the lookup's result
   * - ``inflight``
     - 1
     - set on the pick or the bypass, cleared when the lookup returns to
       the ready set or ends
   * - ``pos``
     - 48
     - on arrival, and at a miss with lengths left or an unclean probe
       (the lengths not yet probed)
   * - ``top``
     - 6
     - the cycle after arrival, and with ``pos`` (index of the longest
       length in ``pos``)
   * - ``pfx``, ``fam``
     - 65
     - on arrival (key-form prefix, unmasked)
   * - ``short``
     - 26
     - on arrival (valid, length and next hop of the short match)

A slot is ready when it is active and not in flight. The pick works in two
registered levels: level one finds, in each group of eight, the lowest ready
slot at or above the head and the lowest overall; level two takes the first
group with a winner at or above the head, else the first group with any
winner, and fires that slot. The fired slot's ``inflight`` bit is set at the
end of the cycle, but level one registered it as a winner again in that same
cycle, so level two masks the slot it fired in the previous cycle. With that
mask level two only ever fires a ready slot (checked by assertion and proved
by ``formal/jl_prb``), and a lookup never has two places in the loop.

Stage hand-over
~~~~~~~~~~~~~~~

The stages ahead of the request register move on registered valids, and
none is loaded over a lookup that stays in it. A stage whose lookup is
younger than the one behind it gives way instead of holding it up.
Neither give-way test waits for the grant:

- P2 moves on when the key register can take its slot. When the pick's
  winner is older than P2's slot, the pick fires in any case, P2 takes the
  winner and its lookup returns to the ready set.
- The key register moves on into the request register when its lookup is
  the oldest candidate there (see "Request and retry"), and into the spare
  when that is empty and not being loaded otherwise. When P2 holds an older
  slot, the key register takes it and its own lookup returns to the ready
  set, unless that lookup moves on in the same cycle. The key register can
  take a new key when it is empty, gives way, or hands its key on whatever
  the grant. A key that leaves only because of the grant (into a granted
  register, or into the spare because a displacement did not happen) leaves
  the key register empty for a cycle, which keeps the grant off the pick.
- The spare goes only into the request register. It also takes the
  request register's lookup when that is displaced.

When the request register stays busy, the spare fills, then the key
register and P2 hold and the pick does not fire, unless an older lookup is
behind them. No lookup is dropped. The bypass loads the key register with
an arriving lookup only in a cycle in which P2 is empty, level one holds no
winner (so nothing fires), and the key register is empty or hands its key on.
Otherwise the arrival waits in the ready set, which is always possible
because every slot has its context. A lookup that gives way has not probed
since its context was last written (see "Context").

Probe record
~~~~~~~~~~~~

From the request register on, a probe carries its own record: slot, family,
length, the 65-bit marker (the prefix masked to the length, followed by the
length's marker bit), banks A and B (both as numbers and as one-hot masks),
buckets A and B, ``rem`` (the positive lengths below this one) and the short
match. The decision register holds
the same record again for the next length, complete with its hash, so a
retry only copies it into the request register.

Next length ahead
~~~~~~~~~~~~~~~~~

The key of the next length depends only on ``rem`` and the marker, both in
the request register. While the request waits for its grant, a log-depth
prefix OR over ``rem`` finds the next length, masks the marker's prefix bits
to it (which also drops the current length's marker bit, as it lies past
the next length's prefix) and takes the length out of ``rem``. The read
stage registers this key on the grant. In the read cycle a second H3 unit
of the lane hashes it and the bank logic of the hash stage turns the hash
into banks and buckets, and the decision register takes the finished
request for the next length. It is computed for every probe with lengths
left and used only on a miss, so it costs no probe and no credit. A lookup
never probes a length that longest-first order would not reach.

Request and retry
~~~~~~~~~~~~~~~~~

The request register is held until both banks are granted. Three sources
can load it: a retry from the decision stage (a miss with lengths left),
the spare register, and the key register through the hash stage. In each
cycle the lane compares the ages of the valid candidates, counted from the
head slot as at the banks, and the register takes the oldest of them when
it is empty or granted in that cycle. It also takes a candidate older than
its own ungranted request. That request is displaced into the spare with
its hashed probe, and when the spare held another lookup that is not the
one moving up, that lookup returns to the ready set. It is younger than
the displaced one, because the spare only ever takes a lookup that is not
older than the request it waits behind.

A retry is a candidate only when no older lookup of the lane was in the
ready set or in P2 in the cycle of its read. The test is registered in the
read stage, so that the reduction over the 64 ready flags stays off the
request mux, and a lookup that becomes ready in the read cycle does not
hold the retry off. A retry that is not a candidate, or that loses to an
older candidate, is not kept waiting. Its lookup returns to the ready set
and comes back through the pick, key and hash stages, four cycles later
than a retry would reach the request register. A spare or key that loses
stays where it is.

These rules and the give-way rules of "Stage hand-over" keep a younger
lookup from holding up an older one in the lane for more than a few
cycles. Take a lookup X of the lane that is in the ready set. The pick
fires it within two cycles (it is the oldest ready slot, and P2 gives way
to it), the key register gives way to it in the next cycle, and then X is
a candidate and displaces any younger request. Younger lookups in the read
and decision stages do not get back in while X waits in the ready set or
P2, because their retries are not candidates, and they lose to X once X is
a candidate. So the younger probes granted in the lane during X's trip are
at most one each from the request register, the spare, the key register
and P2, one from an arrival that bypasses in the cycle after X returns
(level one does not yet show X), and one retry whose read came before X
returned. Once X is a candidate, the register holds X or an older lookup,
and in every cycle in which X is in the register and not granted, an older
request of the other lane or the engine takes one of its banks.

A lookup can still be sent back through the pick after it has passed it,
by three of the rules: a displacement that finds the spare held by a
younger lookup, and the two give-ways. Each such restart is caused by an
older lookup arriving behind it, and costs the restarted lookup up to two
cycles in which no older probe of its lane is granted. The number of
restarts is bounded by the trips of the older lookups through the pick,
but no tighter bound is argued here (see "Probe-work credits").

Returns and displacements happen under bank contention, where a retry
would often meet a busy register anyway, and in the cycles after an older
lookup's fall-back returns it to the ready set. The age compares start from
registers (the slots of the decision, spare, key, P2 and request
registers, the registered retry test and the head). The load of the
request register, a displacement with its spare load, the return of the
spare's lookup, the key register's move into the spare and the return of
a key that gives way follow the grant of the same cycle, a few levels
after it. The P2 give-way does not wait for the encoded winner of level
two. It masks the live level-one winners with the slots older than P2's
slot and reduces them beside level two, and it ends in the pick and
context registers, away from the grant.

Bank grant
~~~~~~~~~~

In ``jl_prb_arb`` a probe gets both of its banks or neither. The older of
the two lane requests goes first, by an age order that is registered a
cycle ahead from the slots that will be in the request registers (each
lane reports every load of its register, into an empty register, on a
grant or by a displacement, and the slot it loads), and the younger takes
its banks when they do not overlap. The engine takes a bank that neither lane asks for, or
its bank ahead of both lanes after it has waited ``JL_HOLD_WAIT`` (16)
cycles. The RAMs read at the end of the grant cycle. Because a probe reads
both of its key's buckets in one cycle from two different banks, the
double-copy rule of the cuckoo moves holds as before.

Read and early decision
~~~~~~~~~~~~~~~~~~~~~~~

In the read cycle the four ways of banks A and B are selected by the
registered one-hot bank masks. For each of the eight raw entries the read
stage computes, side by side:

- the raw match: valid bit set, family equal, marker equal;
- the syndrome (seven check bits recomputed and compared, and the overall
  parity of the 96 stored bits), and from it the clean bit: syndrome zero
  and parity even.

The decision register takes the raw words, the lowest matching entry as a
one-hot, the eight clean bits and whether the probe has lengths left.
Correction is left to the decision stage, because in the read cycle it
would follow the syndrome and not fit beside it.

When all eight entries are clean, each raw entry equals its corrected form
and the decision is taken on the match bits:

- a match ends the lookup with the next hop of the lowest matching entry
  and the probed length;
- a miss with ``rem`` nonzero is a retry;
- a miss with ``rem`` zero ends the lookup with the short match, or with the
  default when there is none.

The result drives the lane's result port into ``jl_rob`` in the decision
cycle itself, through a few gates from the decision register, and the
lookup's unprobed lengths (``rem``) go to the credit return.

Syndrome fall-back
~~~~~~~~~~~~~~~~~~

When any of the eight entries is not clean the raw decision is not used.
In the same decision cycle the lane decodes the eight registered raw
entries again (syndrome, correction, uncorrectable flag), compares the
corrected entries and registers the outcome in the fall-back register,
which drives the result port in the next cycle. The
lookup thus pays one cycle.

.. list-table::
   :header-rows: 1

   * - after correction
     - outcome
   * - a clean match (an entry matches and is not uncorrectable)
     - MATCH, lookup ends
   * - no clean match, some entry uncorrectable
     - ERROR, lookup ends, its unprobed lengths are returned as credits
   * - no match, no uncorrectable entry, lengths left
     - the lookup returns to the ready set
   * - no match, no uncorrectable entry, no length left
     - short match or default

A fall-back miss with lengths left does not retry directly, so that the
request register has a single retry source. The context of an unclean
probe is written in the decision cycle, as for a returning lookup, and the
flags follow from the fall-back register. The correction report for the
error log comes from the fall-back stage, so the records are those of
before.

A lane has one result port. The fall-back register of cycle t holds the
probe that was in the decision stage in cycle t-1 and was unclean, so it
can meet the fast result of the next probe. The registered result goes
first, and the fast result of that cycle waits in a one-entry hold register
for the next cycle. The hold register and the fall-back register are never
full together: both would describe the probe of cycle t-1, which was either
clean or not. After an ECC fall-back each result of the lane is one cycle
late until the first cycle in which the lane has no decision result, so
only a run of results back to back is delayed, each by one cycle.

Result and release
~~~~~~~~~~~~~~~~~~

``jl_rob`` compares each port's slot with its registered head. A result for
the head goes through the per-source decode and the merge into the output
skid buffer in its arrival cycle, and is also written into its slot. The
result ports of the lanes are therefore no longer registered at the sender
(see "Results into jl_rob"). A lookup sent by ``jl_bf`` to ``jl_rob`` takes the
same path, so every lookup spends one cycle in ``jl_rob`` when it is the head
and the output is free. A slot that becomes the head with its result already
stored leaves the cycle after the previous head, so release runs at one a
cycle.

The filter stage has one port for even slots and one for odd slots, and
only the one of the head's parity can carry the head. ``jl_rob`` picks it
with the low bit of its head register ahead of the compare, so the merge
has four sources as it would with a single filter port: the stored head,
the picked filter port and the two lanes. The filter ports come straight
from registers and leave ``jl_rob`` 1,267 ps, so the pick costs nothing
that matters, and the lane ports, which arrive 750 ps into the cycle, pass
the same compare, decode and merge. For example, when the head is slot 6
and the filter stage releases slots 6 and 7 together, slot 6 goes from
``bf_rob0_*`` to the output register in that cycle, slot 7 is written into
its slot from ``bf_rob1_*``, and it leaves in the next cycle.

Synthesis of ``jl_rob`` alone with the port budgets, on ideal clocks without
buffering, gives a worst slack of -96 ps, at the write of a lane result into
its slot. With one filter port it gave -98 ps, at the output buffer. The
layout meets the clock with 73 ps at WC (50 ps with one filter port). The
sign-off watches the path from the lane ports to the output buffer as
``head_merge``, which keeps 205 ps at WC against 223 ps with one filter
port. Its data arrives 3 ps later, and the rest of the difference is the
setup time of another end register.

Timing of one probe
~~~~~~~~~~~~~~~~~~~

For an unloaded lookup whose first probe hits:

.. list-table::
   :header-rows: 1

   * - cycle
     - stage
     - logic in the cycle
   * - 0
     - A
     - the lane's ``bf_prb*_valid``; prefix OR over ``pos`` (6 levels), one-hot of the
       longest length, prefix masked; key register loaded
   * - 1
     - H
     - length code, H3 (AND and a 72-input XOR tree, 8 levels), bank B from
       bank A and the offset, one-hot banks, request mux; request loaded
   * - 2
     - Q
     - arbitration (overlap, age, engine), bank grants, RAM address mux and
       enables; next-length key formed and registered on the grant
   * - 3
     - D
     - macro output (218 ps in the library), row select of the tiled
       macros and bank select (6 levels), raw compare and syndromes; next
       key hashed; decision register loaded
   * - 4
     - R
     - hit and clean reduction, result on ``prb_rob*``, head compare and
       merge in ``jl_rob``; output register loaded
   * - 5
     -
     - ``m_rsp_tvalid``

A miss in cycle 4 with lengths left loads the request register with the
prepared next length at the end of cycle 4 (when no older lookup of the
lane waits), so the second probe is granted
in cycle 5, read in cycle 6 and decided in cycle 7, and its result gives
``m_rsp_tvalid`` in cycle 8. Each further probe adds three cycles. An
unclean probe adds one cycle, and a fall-back miss with lengths left goes
round through the pick (four cycles more than a retry).

Why each stage fits 1,667 ps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A 32-bit add takes about 1.1 ns at the slow corner, so a stage of about 20
levels of simple gates plus register overhead fits. The longest stages:

- H is the hash stage of the previous design with one more input on the
  request mux (about 17 levels), which synthesis met with slack. The hash
  and the bank arbitration stay in different cycles, because together they
  would not fit.
- Q is unchanged from the previous design apart from the slot that the
  age order at the banks takes from each lane. The lane picks it from the
  candidates by six registered age compares, which adds about four levels
  ahead of the register. The next-key
  logic (prefix OR, mask, about 9 levels) ends in registers and is off the
  RAM address path.
- D is the RAM output (218 ps) plus 6 levels of select, then the longer of
  the marker compare (XNOR and a 67-input AND, about 6 levels) and the
  syndrome (a 49-input XOR and the 96-bit parity, 7 levels, and the zero
  test, 3 levels). About 16 levels after the macro. The hash of the next key
  starts from registers and has the whole cycle.
- R: the fast decision is 5 levels from the decision register, and in
  ``jl_rob`` the head arrival, the take and the fan-out to the head pointer
  and slot flags add about 7. The next hop path is an 8-way AND-OR, the
  kind select and the merge, about 10 levels. The retry load waits for the
  lane's grant (the request register must be free or hold a younger
  request), about 13 levels to the request mux. The fall-back decode (syndrome, flip, compare) is about 20
  levels and ends in the fall-back register, which has the whole cycle.

A full-size synthesis of ``jl_prb`` alone (see "Latency and timing as
built") bears this out. Its estimate of the layout meets the clock with
45 ps to spare, and its latest path is the read stage, from the read
record to the clean bits.

Unit boundaries
---------------

Signals between units are named ``<from>_<to>_<name>`` and are registered
at the sender unless noted. All are active high.

jl_req to jl_rob
   ``req_rob_alloc_valid`` with ``_slot``, ``_tag`` and ``_family``,
   registered, in the cycle after acceptance. ``rob_req_free_valid`` pulses once per response
   accepted on ``m_rsp``. Slots are allocated in order, so ``jl_req`` only
   counts credits.

jl_req to jl_idx
   ``req_idx_rd_valid``, ``_family`` and ``_top16`` (address bits 31:16 for
   IPv4, 127:112 for IPv6) in the cycle the index RAM is read. ``jl_idx``
   presents ``idx_bf_*`` exactly ``JL_IDX_RD_LAT`` cycles later.
   ``idx_req_hold_req`` is a level from ``jl_idx``: a walk has waited
   ``JL_HOLD_WAIT`` (16) cycles for a free RAM cycle. ``jl_req`` then
   refuses intake for one cycle, at most once in every ``csr_write_share``
   cycles, which leaves a cycle with ``req_idx_rd_valid`` low.

jl_req to jl_bf
   ``req_bf_valid``, ``_slot``, ``_family``, ``_prefix`` (key form),
   ``_hash`` (48 x 53 bits, length ``17 + i`` at ``[i*53 +: 53]``; for IPv4
   only ``i < 16`` are meaningful) and ``_same`` (48 bits, see "Identical
   lookups") arrive in the same cycle as ``idx_bf_valid`` and the index
   result: ``_short_valid``, ``_short_len``, ``_short_nh``, ``_mask`` (48
   bits, upper 32 zero for IPv4) and ``_uncorrectable``.
   ``bf_req_qcredit_ret`` (9 bits) and ``bf_req_ecredit_ret`` (4 bits)
   return query and reassembly entry credits (see "Credits" under "Filter
   stage"). ``jl_req`` admits a lookup only when 48 query credits and 3
   entry credits are free, and reserves 16 and 1 for IPv4 or 48 and 3 for
   IPv6.

Probe-work credit returns
   ``bf_req_pcredit_ret`` (7 bits) and ``prb_req_pcredit_ret`` (8 bits) are
   counts returned in this cycle.

jl_bf to jl_prb
   ``bf_prb0_valid`` (even slots, lane 0) and ``bf_prb1_valid`` (odd slots,
   lane 1), each with ``_slot``, ``_family``, ``_prefix``, ``_pos`` (bit
   ``i`` is length ``17 + i``, never zero), ``_short_valid``, ``_short_len``
   and ``_short_nh``; at most one a port a cycle, never refused. ``jl_prb``
   holds a context per slot, so there is always room.

Results into jl_rob
   Four ports carry results. Each has ``valid``, ``slot``, ``kind``
   (``JL_KIND_MATCH``, ``_DEFAULT``, ``_ERROR``), ``nh`` and ``len`` (7 bits).

   .. list-table::
      :header-rows: 1

      * - ports
        - slots
        - driven from
      * - ``bf_rob0_*``
        - even
        - the release register of ``jl_bf``
      * - ``bf_rob1_*``
        - odd
        - the release register of ``jl_bf``
      * - ``prb_rob0_*``
        - even (lane 0)
        - the decision stage of lane 0, through the fast-result select
      * - ``prb_rob1_*``
        - odd (lane 1)
        - the decision stage of lane 1, through the fast-result select

   For DEFAULT and ERROR ``nh`` and ``len`` are don't-care and ``jl_rob``
   substitutes the default. No two ports name the same slot in one cycle,
   and every slot is written exactly once per allocation. A filter result
   must come on the port of its slot's parity, because each slot listens to
   that filter port only. ``jl_rob`` takes a lane result for any slot. The
   lane ports are not registered at the sender, so that a hit reaches the
   output register in its decision cycle. ``rob_prb_head`` is the oldest
   allocated slot (the next to release), used for age. ``rob_upd_pending``
   has bit ``s`` set while slot ``s`` is allocated and its result has not
   been written.

Engine ports
   Each engine port is a request level with stable fields, held until the
   unit answers with a one-cycle ``done`` pulse (``idx_upd_op_done``,
   ``bf_upd_wr_done``, ``prb_upd_done``, ``*_init_done``). ``done`` means
   the RAM write has been performed, or for a read that the data is valid
   in that cycle. The request drops in the cycle after ``done`` at the
   earliest; a new request may start then.

jl_upd to jl_idx
   ``upd_idx_op_req`` with ``_code``: INIT writes every entry of both
   families empty. SHORT_INS, SHORT_DEL and SHORT_MOD walk ``_count``
   entries of family ``_family`` from ``_top16`` (count ``2^(16-L)``, first
   entry aligned) with a conditional read-modify-write on the corrected
   entry: SHORT_INS writes (valid, ``_len``, ``_nh``) where the short match
   is invalid or not longer than ``_len``; SHORT_DEL writes (``_cover_valid``,
   ``_cover_len``, ``_cover_nh``) where it is valid with length ``_len``;
   SHORT_MOD writes ``_nh`` where it is valid with length ``_len``. A short
   match of length ``_len`` under the inserted prefix can only be the same
   route, left in the index by a clear entry of its hash-table entry, so
   SHORT_INS overwrites it and the reinsert's next hop takes effect. MASK_SET
   and MASK_CLR set or clear mask bit ``_mask_idx`` of entry ``_top16``.
   Mask bits are never changed by a walk. An entry that reads with an
   uncorrectable error is left as it is, logged and reported for repair.
   CHECK reads entry ``_top16`` and returns ``idx_upd_op_bad`` with
   ``done``, set when the entry read with an uncorrectable error. WRITE
   ignores what it reads and writes entry ``_top16`` whole with fresh check
   bits: short part (``_cover_valid``, and ``_cover_len`` and ``_cover_nh``,
   which are written as 0 when ``_cover_valid`` is clear) and mask
   ``_mask`` (bits 15:0 for IPv4). CHECK and WRITE neither log nor report
   the entry. The walk uses every cycle in which no lookup reads the RAM it
   needs. A read and the write of the same entry are separate RAM cycles,
   and a held cycle writes one entry and reads the next, which is in the
   other RAM.

jl_idx to jl_upd
   ``idx_upd_bad_valid`` with ``_family`` and ``_top16``, and
   ``upd_idx_bad_ready``, is the queue of index entries that read with an
   uncorrectable error (see Index repair).

jl_upd to jl_bf
   ``upd_bf_wr_req`` writes word ``_word`` of bank ``_bank`` with ``_data``
   and its parity, in a cycle the bank does not read, or ahead of the queue
   after 16 cycles of waiting. ``upd_bf_init_req`` writes every word of
   every bank to 0. ``bf_upd_perr_*`` is a valid/ready queue of words that
   read with bad parity, and the engine rewrites each reported word from
   its counter beat between commands (see Index repair for the order of
   jobs). A word whose report cannot be queued is reported again the next
   time a lookup reads it (see "Parity").

jl_upd to jl_prb
   ``upd_prb_req`` with ``_write`` clear reads bucket ``_bucket`` of bank
   ``_bank``. At ``done`` ``prb_upd_rdata`` holds the four corrected
   entries (way ``w`` at ``[w*88 +: 88]``) and ``prb_upd_rerr`` flags the
   ways with an uncorrectable error. With ``_write`` set it writes
   ``_wdata`` with its check bits into way ``_way``. The engine uses a bank
   in a cycle when no probe uses it, or ahead of the probes after 16 cycles
   of waiting. ``upd_prb_init_req`` writes every entry empty.

   ``jl_prb`` registers a request in the cycle it rises, in a copy for the
   request's bank that holds the bucket, the way, the write flag and the
   write word with its check bits, which are encoded ahead of the register.
   The bank grant, the RAM address, data and enable selects and the answer
   work from this copy, so no engine port reaches a RAM pin in the cycle it
   arrives. For a request that rises in cycle a at an idle bank, the RAM is
   read or written at the end of a+1, the words are corrected in a+2, and
   ``done`` is high in a+4. ``prb_upd_rdata`` comes from a register of its
   own, loaded from the corrected words, which is placed at the port. A
   request is loaded once. Nothing is loaded in the cycle after ``done``, so
   a level still up there is not taken twice, and a new request that rises
   in that cycle is loaded in the next one. Its waiting counts from the
   cycle in which it rose.

Timing at the boundaries
   ``rob_req_free_valid`` pulses the cycle after the response handshake,
   and a lookup accepted in cycle t is in ``rob_upd_pending`` from t+2, so
   the engine keeps retaking its fence snapshot for a few cycles after its
   last write. Credit returns are registered in ``jl_req`` and count one
   cycle late. ``jl_idx`` gives ``done`` the cycle after its last write and
   ignores a request in the cycle after ``done``. A SHORT_DEL without a
   covering route writes the short match as invalid with length 0 and next
   hop 0. An uncorrectable entry read by a lookup is presented with short
   valid 0 and an empty mask. The ``*_stat_*`` events of ``jl_req``,
   ``jl_bf`` and ``jl_prb`` are registered and may trail their event by up
   to three cycles. ``bf_stat_positives`` counts a lookup's positive
   lengths when it is released, and ``bf_stat_bypass`` (2 bits) the lookups
   on the two ``jl_rob`` ports in the cycle.

Error records and statistics
   ``*_err_valid`` with a 64-bit ``*_err_rec`` (word 1 in bits 63:32, word 0
   in 31:0, as in interface.rst) carries at most one record per unit per
   cycle. The further errors of the same cycle are not logged, and the unit
   gives their number by kind in the same cycle as the record, from a
   register, so no wide count reaches ``jl_csr`` late in a cycle. The index
   gives ``idx_err_drop_corr`` and ``idx_err_drop_uncorr`` (2 bits each,
   since a cycle has at most three index errors), the hash table gives
   ``prb_err_drop_corr`` and ``prb_err_drop_uncorr`` (5 bits each, for up to
   20 entries), and the filter gives ``bf_err_drops``, which are all parity
   errors. ``jl_csr`` adds each count into its kind's counter (0x170 to
   0x180) beside the logged records and the sum of all of them into 0x18C,
   and a nonzero count sets its ERR_STATUS bit as a record would. For
   example, a walk that reads two entries with corrected errors in the cycle
   that a lookup meets another one gives one lookup record and
   ``idx_err_drop_corr`` of 2, so 0x170 grows by 3 and 0x18C by 2.
   ``*_stat_*`` are per-cycle event counts that ``jl_csr`` accumulates.

Port budgets
------------

Every unit is laid out on its own, so a path from one unit into the next is
timed in two halves. The sender's layout ends it at the port with an output
delay X and leaves it 1,667 - X ps, and the receiver's layout starts it at
the port with an input delay Y and leaves it 1,667 - Y ps. The two halves
make a path that meets the clock in the block only when

   X + Y >= 1,667 + 100 + 50 = 1,817 ps,

where 100 ps is the allowance for the wire between the two units and 50 ps
the allowance for the clock skew between them. For example, ``jl_prb``
drives its results with X = 1,067 and keeps 600 ps for the decision
register and the fast-result select, and ``jl_rob`` takes them with Y = 750
and keeps 917 ps for the compare with its head and the merge into the
output buffer. That is 1,517 ps of logic, and the wire and skew get the
remaining 150 ps.

Hold is bounded the same way. Every sender keeps its shortest path to a
port at 30 ps or more at BC (minimum output delay -30), where a register
and its output gate take about 40 ps, and every receiver counts on no more
than that less the skew (minimum input delay -20). A path through a unit
gets hold buffers where it is shorter than the 50 ps between the two.

A port driven straight from a register gets X = 1,417, which leaves the
sender 250 ps for clock to output, the port buffer and the skew within its
unit. The receiver then has 1,267 ps. In the ``jl_rob`` layout a registered
output takes 186 ps from its register's clock at WC. Where both sides have
logic, the cycle is split between them according to the logic found in the
RTL and in the port paths of each unit synthesized at the layout's sizes.
Every port outside the block is budgeted against a register on the other
side, which gets the same 250 ps.

``syn/jl.sdc`` holds the groups below, by name pattern, so that a new port
of a pair (``bf_req_*``, for example) falls into its group. A port takes the
first group that names it. The file refuses a pair that does not add up and
a port of the design that no group names, which stops synthesis and the
layout flow. The layout flow applies the same groups again after the clock
tree, against the clock at a register of the unit.

.. list-table::
   :header-rows: 1

   * - group
     - ports
     - X (ps)
     - Y (ps)
     - sender / receiver logic (ps)
     - why
   * - from registers
     - ``req_rob_*``, ``req_idx_*``, ``req_bf_*``, ``idx_bf_*``,
       ``idx_req_*``, ``bf_prb0_*``, ``bf_prb1_*``, ``bf_rob0_*``, ``bf_rob1_*``, ``bf_req_*``,
       ``prb_req_*``, ``rob_prb_*``, ``rob_req_*``, ``prb_upd_*``,
       ``rob_upd_*``, ``*_err_*``
     - 1,417
     - 400
     - 250 / 1,267
     - registered at the sender (``idx_req_hold_req`` is an OR of the lane
       flags)
   * - ``statistics``
     - ``*_stat_*``
     - 1,317
     - 500
     - 350 / 1,167
     - registered at the sender, which can sit far from its port in a large
       unit; ``jl_csr`` only adds a few bits ahead of a register
   * - ``prb_rob``
     - ``prb_rob0_*``, ``prb_rob1_*``
     - 1,067
     - 750
     - 600 / 917
     - fast-result select in ``jl_prb``, head compare and merge in
       ``jl_rob``
   * - ``idx_upd``, ``bf_upd``
     - ``idx_upd_*``, ``bf_upd_*``
     - 1,217
     - 600
     - 450 / 1,067
     - queue head select in the sender, job pick in ``jl_upd``
   * - ``repair_ready``
     - ``upd_idx_bad_ready``, ``upd_bf_perr_ready``
     - 450
     - 1,367
     - 1,217 / 300
     - job pick, with paths through ``jl_upd`` (table below)
   * - ``upd_idx``
     - ``upd_idx_*``
     - 1,317
     - 500
     - 350 / 1,167
     - request register with a large fan-out, walk decode in ``jl_idx``
   * - ``upd_bf``
     - ``upd_bf_*``
     - 1,367
     - 450
     - 300 / 1,217
     - request register with a large fan-out
   * - ``upd_prb``
     - ``upd_prb_*``
     - 1,267
     - 550
     - 400 / 1,117
     - select between relocation and command, then check-bit encode into
       the request copies of ``jl_prb``
   * - ``csr_lkp_enable``
     - ``csr_lkp_enable``
     - 917
     - 900
     - 750 / 767
     - path through ``jl_csr`` and ``jl_req`` (table below)
   * - ``upd_csr``
     - ``upd_csr_*``
     - 1,267
     - 550
     - 400 / 1,117
     - busy flag from a few gates, lookup enable through ``jl_csr``
   * - ``csr``
     - ``csr_*``
     - 1,317
     - 500
     - 350 / 1,167
     - registers behind a clamp
   * - ``reset``
     - ``rst_n`` of a unit
     - 1,217
     - 600
     - 450 / 1,067
     - flop of ``jl_rst_sync`` and the reset tree of the block
   * - outside, inputs
     - ``s_lkp_tvalid``, ``s_lkp_tdata``, ``m_rsp_tready``, ``s_cmd_tvalid``,
       ``s_cmd_tdata``, ``m_sts_tready``, ``s_axil_*`` inputs,
       ``m_axi_*`` inputs
     - 1,417
     - 400
     - 250 / 1,267
     - register outside the block
   * - outside, outputs
     - ``s_lkp_tready``, ``m_rsp_tvalid``, ``m_rsp_tdata``, ``s_cmd_tready``,
       ``m_sts_tvalid``, ``m_sts_tdata``, ``s_axil_*`` outputs, ``m_axi_*``
       outputs, ``irq``
     - 400
     - 1,417
     - 1,267 / 250
     - register outside the block

A few outputs depend on inputs of the same unit in the same cycle. Such a
path gets what its two neighbours leave, 1,667 - Y - X ps, with Y of its
input and X of its output, and the ports at its ends have pairs of their
own so that this stays positive. The last column is the synthesis estimate
of the path through the unit.

.. list-table::
   :header-rows: 1

   * - unit
     - from
     - to
     - left (ps)
     - estimate (ps)
   * - ``jl_req``
     - ``csr_lkp_enable``
     - ``s_lkp_tready``
     - 367
     - 81
   * - ``jl_req``
     - ``csr_write_share``
     - ``s_lkp_tready``
     - 767
     - 393
   * - ``jl_req``
     - ``csr_lkp_limit``
     - ``s_lkp_tready``
     - 767
     - 358
   * - ``jl_req``
     - ``idx_req_hold_req``
     - ``s_lkp_tready``
     - 867
     - 211
   * - ``jl_csr``
     - ``upd_csr_init_busy``, ``upd_csr_init_done``
     - ``csr_lkp_enable``
     - 200
     - 67
   * - ``jl_upd``
     - ``idx_upd_bad_*``, ``bf_upd_perr_*``
     - ``upd_idx_bad_ready``, ``upd_bf_perr_ready``
     - 617
     - 479
   * - ``jl_upd``
     - ``idx_upd_bad_*``, ``bf_upd_perr_*``
     - ``s_cmd_tready``
     - 667
     - 335
   * - ``jl_upd``
     - ``s_cmd_tvalid``, ``csr_upd_enable``
     - ``upd_idx_bad_ready``, ``upd_bf_perr_ready``
     - 817, 717
     - 260
   * - ``jl_upd``
     - ``m_axi_rvalid``, ``m_axi_rresp``
     - ``m_axi_bready``
     - 867
     - 110

The ``csr_lkp_limit`` row comes from a synthesis of ``jl_req`` alone with
the constraint file, in which the ``csr_write_share`` path took 414 ps. The
limit reaches the compare straight from a register of ``jl_csr``.

The lookup enable crosses two units in one cycle. The engine's init flags
leave ``jl_upd`` within 400 ps, pass ``jl_csr`` in 200 ps and ``jl_req`` in
367 ps, and reach the register outside in its 250 ps, with 150 ps for each
of the three hops, which is exactly the period.

One group of paths does not fit its budget yet. ``jl_bf`` runs
``req_bf_*`` and ``idx_bf_*`` through about 1,360 ps of pack logic in its
last layout (see "Latency and timing as built"), against the 1,267 ps that
a registered sender leaves, and needs the register stage after the pack
logic.

The select of ``upd_prb_*`` in ``jl_upd`` drives about 110 muxes, and the
synthesis estimate of 674 ps is over its 400 ps. The estimates are on ideal
clocks without wires and with high fan-out nets unbuffered, so they
overstate such nets. In the layout of ``jl_upd`` the state decode and the
buffer tree behind it take 366 ps, and the port meets its budget by 24 ps.
In ``jl_prb`` the port ends at the request copies, after the check-bit
encode, and the RAM pins are driven from the copies, which have the whole
cycle (see "jl_upd to jl_prb"). No engine path is among the worst of its
layout, which meets the clock by 27 ps on registered outputs
(``prb_err_rec`` and ``prb_upd_rdata``). The layouts of ``jl_rob``,
``jl_csr``, ``jl_idx``, ``jl_prb`` and ``jl_upd`` with these budgets are in
the README.

The full-size synthesis (``make synth``) sees the joined paths whole, on
ideal clocks without wires or buffering, and ``between.rpt`` gives the worst
path from each unit into each other one. A joined path needs 150 ps of slack
there to leave room for the wire and skew allowances. On revision 18b61ac
the pairs with logic on both sides have +476 ps (``jl_bf`` to ``jl_upd``),
+219 ps (``jl_idx`` to ``jl_upd``), +178 ps (``jl_upd`` to the request
copies of ``jl_prb``), +151 ps (``jl_upd`` to ``jl_idx``, the op length
register into the row write enables of an index RAM) and -29 ps
(``jl_prb`` to ``jl_rob``, from a lane's fall-back valid to the head
register). Into ``jl_bf`` they have +270 ps from ``jl_upd`` (the write
copies), +18 ps from ``jl_req`` and -117 ps from ``jl_idx`` (the pack
logic above). Because the reassembly path of ``jl_bf`` misses by 593 ps,
synthesis aims at what is in reach for the whole clock, and the other
paths of that run can come out weaker than they would alone.

Filter stage
------------

The filter stage (``jl_bf``) takes one lookup a cycle from the front end
and hands it on, in arrival order, to ``jl_prb`` with its positive lengths
or to ``jl_rob`` when it has none, up to two lookups a cycle. Every queried length of a lookup, up to
all 48, becomes one query, and the queries of all lookups form one stream
that is cut into 32 lanes. A lookup therefore costs its query count over
32 issue slots and never more, whatever the number of its lengths, and no
lookup goes back through ``jl_req``. The stage is built from seven parts,
one module each.

.. list-table::
   :header-rows: 1

   * - part
     - module
     - contents
   * - pack
     - ``jl_bf_pack``, ``jl_bf_rank``
     - length ranks, lane select, the pack register, the identical-lookup
       check, entry allocation, credit returns at the mask
   * - lanes
     - ``jl_bf_lanes``
     - 32 lane queues of ``BF_LANE_ROWS`` (16) queries, the oldest query,
       query credit returns
   * - issue
     - ``jl_bf_issue``
     - same-bank order of the lane heads, two ports a bank, staging, bank
       room
   * - bank (x32)
     - ``jl_bf_bank``
     - ``BF_QDEPTH`` (6) entry queue, read pick and coalescing, held word,
       one tester, one answer port; the RAM beside it
   * - reassembly
     - ``jl_bf_reasm``
     - 64 entries of sixteen slots, lookup records, in-order release of up
       to two lookups a cycle, two positive-length stages, credit returns at
       release
   * - parity
     - ``jl_bf_perr``
     - error log, dropped-record count, repair reports
   * - top
     - ``jl_bf``
     - engine writes and initialisation, statistics, credit sums

Query stream
~~~~~~~~~~~~

Queries are numbered in arrival order, and the queries of one lookup go
longest length first. Query ``n`` of the stream belongs to lane
``n mod 32``. A lookup whose first query is number ``w`` and which queries
``k`` lengths puts its query of rank ``r`` (the number of its queried lengths
longer than this one) into lane ``(w + r) mod 32``. A lookup with 48
lengths thus fills lanes ``w`` to ``w + 31`` once and sixteen of them a
second time, and the next lookup starts in the lane after its last query.
For example, a lookup with 12 queries at ``w = 26`` takes lanes 26 to 31 and
0 to 5, and the next lookup starts at lane 6.

Each lane is a queue of ``BF_LANE_ROWS`` queries in stream order, and each
lane issues its head on its own as soon as the head's bank takes it. So a
query that waits for a busy bank holds back only the later queries of its
own lane, and the other 31 lanes go on.

Bank choice
~~~~~~~~~~~

The filter bank of a query is taken from its family, its length and the top
21 bits of its prefix as far as the length keeps them, so that the queries
of one lookup go to different banks. The seed matrix fixes the bank columns
(hash bits 4:0) of 50 of its 72 rows: the rows of prefix bits 21 to 63 are
zero there, the rows of length bits 0 to 4 hold the identity, and the rows
of length bits 5 and 6 hold 16 and 5. The family row and the 21 rows of
prefix bits 0 to 20 keep their programmed bank bits. Every queried length
(17 to 64) keeps the whole /16 in the key, so

.. code-block:: text

   bank = T(family, prefix bits 0 to min(L, 21) - 1) XOR f(L)
   f(L) = L[4:0] XOR (L[5] ? 16 : 0) XOR (L[6] ? 5 : 0)

where ``T`` is the H3 bank hash of the family and those prefix bits. The
word and the six bit positions still come from all 72 rows, so one H3 hash
of the full key still gives bank, word and bits. ``interface.rst`` ("Key
and hash") lists the fixed rows.

The queries of a lookup at lengths 21 to 64 all have the same ``T``, which
we call ``T21``. ``f`` maps the lengths as follows.

.. list-table::
   :header-rows: 1

   * - lengths
     - ``f(L)``
   * - 17 to 31
     - 17 to 31
   * - 32
     - 16
   * - 33 to 47
     - 17 to 31 (``L - 16``)
   * - 48
     - 0
   * - 49 to 63
     - 1 to 15 (``L - 48``)
   * - 64
     - 5

The IPv4 lengths 17 to 32 get 16 distinct values, so an IPv4 lookup puts at
most one of its queries of length 21 or more in a bank. The IPv6 lengths
share a value in the pairs ``(L, L + 16)`` for ``L`` from 17 to 31 and in
the pair (53, 64), sixteen pairs in all. A lookup that queries every length
from 21 to 64 therefore puts two queries in each of the banks ``T21 XOR 21``
to ``T21 XOR 31`` and ``T21 XOR 5``, and one in each of the others. The
heavy IPv6 lengths of the public-shaped table (48, 32, 44, 40, 36, 29, 56
and 64) go to ``T21 XOR`` 0, 16, 28, 24, 20, 29, 8 and 5, all different.
With ``f(L) = L[4:0]`` the pairs were ``(L, L + 32)``, and a stream of one
/16 querying both 32 and 64 ran at 0.5 lookups a cycle. With random banks a
46-length lookup put three to five queries into some bank, and that bank's
one answer a cycle set the lookup's time in the stage.

The lengths 17 to 20 keep only part of prefix bits 16 to 20, so each has
its own ``T``, which differs from ``T21`` by the bank bits of the rows of
its cleared prefix bits that are set in the address. Such a query lands in
a bank unrelated to the lookup's other queries, unless those bits of the
address are zero. This is the price of the spread below. A lookup that
queries some of the lengths 17 to 20 can put one more query into a bank
that already has one or two, and at worst all four into one bank that
already has two. For
example, an IPv4 lookup with ``T21 = 5`` that queries 24 and 22 uses banks
29 and 19, and its query of 20 uses bank 17 when address bit 20 is clear and
``17 XOR b`` otherwise, where ``b`` is the bank bits of row 43.

Lookups of different /21s have unrelated ``T21``, so across lookups the
queries still meet the banks at random. Lookups of one /21 use the same
banks for their lengths of 21 or more, one query a lookup in each of those
lengths' banks and two where both lengths of a pair are queried. A stream
of lookups of a single /21 that queries both lengths of a pair is
therefore held to 0.5 lookups a cycle by that bank. The lookup rate
targets are set for lookups spread over many /16s, as the performance tests
draw them. Nothing in the filter stage changes for this. ``jl_csr`` holds
the fixed bits as constants, and ``jl_req``, ``jl_prb`` and ``jl_upd`` all
hash with its ``csr_seed``, so they agree on every key.

The bank bits of rows 43 to 47 spread the routes of one /16 and length of
21 or more over the banks by prefix bits 16 to 20. The default seed has
them linearly independent, so the 32 values of those bits give 32
different ``T21`` for one /16. A programmed seed should keep them so.
Otherwise the spread is smaller, but the answers do not change.

Packing
~~~~~~~

A lookup arrives (cycle t, ``idx_bf_valid``) with the 48 hashes from
``jl_req`` and the mask from ``jl_idx``. The queried lengths are the mask
bits that belong to the family (the low 16 for IPv4), or none when the
entry is uncorrectable. A follower (see "Identical lookups") keeps its
queried lengths in its record and for its probe-work credits, but issues no
query, so its ``k`` in the stream is 0.
The lane of each length is its rank plus ``w``, modulo 32, and ranks 32 to
47 are the second query of their lane. Rather than have every lane pick its
query from the 48 hashes, the pack moves the hashes into rank order and
then turns them by ``w``. A length's gap is the number of lengths above it
that are not queried, and its rank is its place in the list of 48, counted
from the longest, less its gap. The hashes move down by their gaps in two
steps. Within each group of eight lengths the queried ones move down by
their gap inside the group, a count over at most seven lengths. Then
each group moves down as one block by the number of lengths not queried in
the groups above it, which ``jl_bf_rank`` gives with the total ``k``. Each
step takes two bits of the gap a stage, lowest first, and because the gaps
never fall from one length to the next shorter one, no two hashes
meet at a stage. The group step's selects do not ride with the data.
Before stage ``s`` the block of group ``g`` fills the positions from
``40 - 8g - (gap mod 4^s)`` upward, one per queried length, so whether a
position holds an entry of ``g``, and whether that entry moves by ``c x
4^s``, follows from the group counts and gaps alone. All three stages'
selects are formed side by side from them, and the late gap sums meet the
data once rather than once a stage. An IPv4 lookup counts the 32 IPv6 lengths as not queried. For
example, an IPv6 lookup that queries lengths 64, 61 and 40 moves 61 down by
two places and 40 down by 22, so they take ranks 0, 1 and 2. The turn by
``w`` then places ranks 0 to 31 as the first queries of the lanes and ranks
32 to 47 as the second queries. It is controlled by a register, so only its
mux depth follows the compaction.

The pack register takes, at the end of cycle t, for every lane up to two
queries (bank, word, bit positions, and the reassembly tag), and the
lookup's record for reassembly: context (slot, family, prefix, short match,
uncorrectable: 99 bits), queried mask (48), follower bit, first entry, span,
``k`` and the six group counts of the queried mask. The register splits the
path from the input ports through the counts, the compaction and the turn
from the lane queues and reassembly, at a cycle of latency. Also in cycle
t, ``w`` advances by ``k`` and the entry pointer by the span, both from
registers, so the pack logic is the only deep path of the cycle.

A query's tag is its reassembly entry and slot, 10 bits: rank ``r`` of a
lookup whose first entry is ``e`` goes to entry ``e + r / 16``, slot
``r mod 16``. The span is ``ceil(k / 16)``, and 1 for a lookup with no
query, which still needs its record. An IPv4 lookup always takes one entry
and an IPv6 lookup at most three.

Credits
~~~~~~~

The front end never stalls, so ``jl_bf`` must always have room for what
arrives. ``jl_req`` keeps two pools besides the probe-work credits:

* query credits, ``32 x BF_LANE_ROWS`` (512), for places in the lanes;
* entry credits, 64, for reassembly entries.

A lookup is accepted only when at least 48 query credits and 3 entry
credits are free, whatever its family, so the check is a compare of two
registers. It then reserves 16 and 1 (IPv4) or 48 and 3 (IPv6).

The surplus (reserved queries less the lookup's issued queries, reserved
entries less its span) is counted in the arrival cycle from the mask, and
``jl_bf`` registers it, summed with the credits freed in the lanes and by
release, into ``bf_req_qcredit_ret`` (9 bits) and ``bf_req_ecredit_ret``
(4 bits). ``jl_req`` adds the returns into its pool registers in the next
cycle and compares the pools with 48 and 3 directly, so a lookup accepted
in cycle a holds its whole reservation for six cycles (a to a+5) and its
surplus is free again for an acceptance in a+6. Every register stage on
this loop costs the mean reservation, about 26 query credits at one lookup
a cycle with 30% IPv6.

Query credits come back in stream order, when the oldest query of the
stream has issued. ``jl_bf_lanes`` keeps the position of every lane's head,
and the oldest query is the lowest of them (the write position when every
lane is empty). A credit returns when that position moves past a query.
The lanes compute the oldest position from their registered counts in the
cycle after a pop, and the return goes straight into ``jl_bf``'s output
register, so a lane place is free for an acceptance three cycles after its
query issued. The lanes add the pack's surplus to the previous oldest
position's complement ahead of time, so the late oldest position meets a
single adder on its way to that register.
Because every query of the lanes then lies between the oldest one and the
write position, no lane ever holds more than ``BF_LANE_ROWS`` queries,
whatever the other lanes do. Returning a credit when a query issues would
not be safe: a lane stuck behind a busy bank could be handed more queries
than it holds, while the count over all lanes stayed within the pool.

Probe-work credits. A lookup that arrives in cycle t (``idx_bf_valid``)
has reserved ``R`` probe-work credits (16 for IPv4, 48 for IPv6), and ``Q``
is the count of its queried lengths (0 for an uncorrectable entry). In the
filter stage it holds credits only for its unanswered queries and its
positive answers, and every credit comes back to ``jl_req`` exactly once,
either from ``jl_bf`` or from ``jl_prb``:

.. list-table::
   :header-rows: 1

   * - credits
     - returned
     - on ``bf_req_pcredit_ret`` in
   * - ``R - Q``, the surplus
     - by ``jl_bf``, counted from the mask
     - t+2
   * - one per negative answer
     - by ``jl_bf``, counted over the 32 answer registers
     - c+2, where c is the cycle the answer is in its bank's answer
       register
   * - one per positive answer of a lookup sent to ``jl_prb``
     - by ``jl_prb``, one per probe and the rest when the lookup ends
     - never
   * - ``Q - P`` of a follower, where ``P`` is the count of positive
       lengths it takes from its leader (0 when it goes to ``jl_rob``)
     - by ``jl_bf``, at release
     - r+2, where r is the cycle it leaves the ring (the cycle before it
       is in the release register)

A lookup that is not a follower and goes to ``jl_rob`` has had every
query answered negative, so it has nothing left to return at release, and
one that goes to ``jl_prb`` hands its positive answers on as the probe
work of its positive lengths. A follower issues no query, so it holds
``Q``, its leader's queried count, until its release. An uncorrectable
entry and a mask with none of the family's lengths give ``Q = 0``, so
such a lookup returns its whole reservation at t+2, whether it is bypassed
or not.

In each cycle the output register takes the pack's surplus, the
registered count of the previous cycle's negative answers, the returns of
the release register and the carry, and the port carries their sum up to
127. Three returns of one cycle can exceed that (48 + 32 + 2 x 48), and the
excess waits in the carry, wide enough for the whole pool, so the port is
never early and a credit is late only while the sum is above 127. A reset
clears the carry, the count and every pool together.

For example, an IPv6 lookup A arrives at t with 10 queried lengths in 10
different banks, and an identical lookup B, a follower, arrives at t+1.
Both reserve 48. The port carries 38 at t+2 for A and 38 at t+3 for B. A's
answers are in the answer registers at t+4, nine negative and one
positive, and the positive one gets a port in that cycle. A and B leave
the ring together at t+4, both for ``jl_prb`` with the same positive
length. At t+6 the port carries 9 for A's negative answers and 9 for B
(``Q - P = 10 - 1``), 18 in all, and ``jl_prb`` returns A's and B's last
credit with their probes. Had all ten answers been negative, both would
go to ``jl_rob`` and the port would carry 10 + 10 at t+6.

Lanes
~~~~~

Each lane takes up to two queries a cycle from the pack register, in
stream order, and offers its head to the issue stage. An empty lane offers
its pack register query directly, so a query can issue in the cycle after
it was packed. The lanes also compute the oldest position, from their head
positions, registered, and the credit return from its advance.

The row of a query follows from its stream position: position ``n`` is held
in row ``(n / 32) mod BF_LANE_ROWS`` of lane ``n mod 32``, because every
position of the stream is used and each lane is written in order from row
0 after reset. The two queries a lane takes in one cycle therefore go to
two adjacent rows, one even and one odd. We keep the rows as an even and an
odd half, and each lane swaps its pair once, by the parity of its write
row, so that every row is loaded from one source only. This takes the
two-way choice out of all 16 rows and leaves one in front of each half.

The head row is selected by the one-hot read pointer alone, and the
lane's empty flag then picks between that row and the pack register, so
the empty flag loads one two-way choice a bit rather than every row. Each
lane also keeps the bank of its head row in a register of its own (five
bits), loaded at the end of each cycle from the row that will be read next,
or from the pack register when that row is being written. The issue stage
orders the heads by these registers and the pack register's bank bits, and
the full head is needed only for the staging register.

The lanes keep 16 rows although they are over their cell share. With 14
rows and 448 query credits the filter unit testbench (``dv/unit/bf``, run
by ``make test``, with its query credit constant set to 448 for the run)
gave 0.9861 lookups a cycle on the public-shaped stream, below the 0.99
target, while the 32- and 48-length runs stayed at 0.67 and 0.45.

Issue
~~~~~

Each bank has two ports, one for the even lanes and one for the odd lanes.
The issue stage orders the lane heads from the lane of the oldest position
upward, wrapping at 31, and port ``p`` of bank ``b`` takes the first head
in that order among the lanes of parity ``p`` that go to bank ``b``. Both
ports issue when the bank has room for two. With room for one, only the
port whose head comes first in the order issues. A head that issues is
popped by its lane. Each port is an AND-OR over 16 lanes, and the 64 ports
are registered (staging, ``BF_WORD_AW + 36 + 10`` bits each). The oldest
query of the stream comes first at its bank, so it issues as soon as its
bank has room, and the oldest position, and with it the query credits,
always moves on. The oldest position is registered, so after it moves the
order starts from the old lane for one cycle, and the new oldest query
comes first a cycle later.

A port's valid bit does not wait for the lane that wins it. Port ``p``
of bank ``b`` is valid when any head of parity ``p`` goes to bank ``b`` and
the bank has room for two, or room for one and the first head at the bank
is of parity ``p``. The order decides only which lane feeds the port and is
popped.

A bank's two ports serve fixed halves of the lanes, so a bank whose two
heads are both in even lanes takes one of them a cycle. The cycle model
shows a loss of 0.002 lookups a cycle from this against two ports open to
every lane (0.9947 against 0.9949 with fourteen lane rows), and it halves
the select.

The stage keeps a room count per bank (0 to ``BF_QDEPTH``), less the
queries issued and plus the entry the bank freed, which reaches it one
cycle late. Because the count also holds the staged queries and that late
entry, a bank queue is never offered more than it can hold, and the
checker asserts that it never holds more than ``BF_QDEPTH``. The count
register lags by one cycle: it takes off the ports staged in the cycle
before, which are in the staging register, and the room a cycle decides
on is that register less those ports. Both come from registers, so the
grants of the cycle load only the staging register and the lane pops, and
the room is the same, cycle by cycle, as with a count that took the grants
at once.

Bank
~~~~

Each bank holds up to ``BF_QDEPTH`` queries, each in a state: waiting or
read. In a cycle in which the bank may read, the oldest waiting query (an
incoming one when none waits) gives the word, and every waiting or incoming
query for that word becomes read. The RAM is addressed straight from this
pick, so a query that finds its bank idle is read in the cycle it arrives.
The read word (65 bits with parity) is tested in the next cycle and also
kept in the bank's held-word register. The bank answers its lowest-numbered
read query in every cycle in which its answer register is free, by
selecting the six bits of the word (RAM output in the first cycle of a
group, held word after) and ANDing them; a bad parity makes the answer
positive. An answer is (valid, positive, tag), registered at the bank, and
its entry is freed when it is answered.

Reassembly takes every negative answer in the cycle it is in the answer
register, but writes positive answers through only four ports (see
"Reassembly"). A positive answer stays in the answer register until
reassembly takes it, and the register is free in a cycle in which it holds
no answer, a negative one, or a positive one that is taken in that cycle.
While it waits, the bank answers nothing else and its entries stay queued.

The bank may read when no read query remains, or when one remains and the
answer register is free in that cycle, so the last query of a group is
answered in the read cycle and a new word reaches the tester only after the
previous group is done. A bank answers one query a cycle, which matches the
one word it reads a cycle, and coalescing saves reads and RAM power rather
than answer slots. A positive answer that waits for a port costs its bank
a cycle for each cycle it waits. The port pick works on the answer
registers and reaches the bank's RAM enable through a few gates. The bank
chooses the entry it would answer and tests it against the word from its
own registers, and the pick's take only enables the answer register and
the entry updates, because it arrives late in the cycle.

An engine write takes the RAM in a cycle in which the bank does not read,
or at once when it has waited ``JL_HOLD_WAIT`` (16) cycles. Initialisation
writes every word of every bank and blocks reads while it runs. A write
never changes a group that has been read, because its answers come from
the held word.

Engine writes
~~~~~~~~~~~~~

The engine's write request goes to one of 32 banks, and its data would
otherwise drive the write data pins of every filter RAM from one input.
``jl_bf`` therefore registers a write before any bank sees it. Each bank
has its own copy of the word address and data. In a cycle in which
``upd_bf_wr_req`` is high, no initialisation runs, no write of the stage is
pending or in progress and the cycle is not the one after
``bf_upd_wr_done``, the write becomes pending. The copy of bank ``upd_bf_wr_bank`` takes the
request's word and data in every cycle in which no write is pending or in
progress, whatever the request level, so the late request bit only sets
the pending flag, and a copy is read only while its write is pending. The
other copies keep their old contents, so each copy drives only its own RAM, and the bank's parity tree, which is formed
from the copy, ends at the pins of that RAM alone. With a copy shared by
four banks, synthesis shares the parity tree too, and its last gate drove
the parity pins of eight macros (-789 ps in the strict report). A request level is thus loaded once, even
when it is still up in the cycle after ``done``, and a new request that
rises in that cycle is loaded in the next one.

From the next cycle the pending write is offered to its bank, which takes
it as described under "Bank": in a cycle in which it does not read, or at
once when it has waited ``JL_HOLD_WAIT`` (16) cycles, counted from the
first pending cycle. ``bf_upd_wr_done`` is high for one cycle, two cycles
after the cycle in which the RAM is written. For a request that rises in
cycle a at an idle bank, the RAM is written in a+1 and ``done`` is high in
a+3, one cycle later than a write taken straight from the request. The
request stays up until ``done``, so the word is written inside the request
level, as the quiet interval of "Identical lookups" and the engine's fence
require, and ``done`` still means that the RAM holds the new word.

Initialisation uses the same copies. ``upd_bf_init_req`` starts a run that
writes word 0 to the last word of every bank, one word a cycle. In each
cycle of the run every copy holds the address of that cycle and zero data,
and every bank takes it at once as an urgent write, which also blocks its
reads. The RAM pins therefore see only the copies, never a choice between
the copies and zero. ``bf_upd_init_done`` follows the last write by two
cycles, as before. A write request that arrives during initialisation waits
for it to end.

Reassembly
~~~~~~~~~~

Reassembly is a ring of 64 entries of sixteen slots in arrival order. A
lookup takes ``span`` adjacent entries, allocated in the pack register
cycle, and its record goes into a record store. Every entry holds a count
of its unanswered slots and a positive bit per slot. At allocation the
lookup's entry ``j`` (from 0) gets the count ``min(16, k - 16j)``, or 0 for
a follower and a lookup with no query, and its sixteen positive bits are
cleared. A lookup is complete when the counts of all its entries are zero,
counting this cycle's answers, so a lookup can leave in the cycle its last
answer arrives.

Answers. In every cycle each entry's count goes down by the number of this
cycle's answers to it that count. The negative ones are a 6-bit decode of
the entry part of each answer port's tag and a count over the 32 ports for
each entry, which does not wait for the positive ports, and the positive
ones written this cycle, at most four, come off last. A
negative answer counts in the cycle it is in its bank's answer register.
Positive answers are rare (about one per probed lookup, plus false
positives at about 0.003 per query), so they are written through four
positive ports, which any bank can use. The banks are ordered from a start
bank that moves on by one every cycle. Ports 0 and 1 take the first and the
last positive answer in that order, and ports 2 and 3 the first and the
last of the other positive answers. The start bank is also held as a
register mask of the banks from it up, and a prefix count saturated at two
over each part of the order (from the start bank up, and below it) gives
the first two and the last two answers in one pass. A port sets the positive bit of its
answer's tag and lets the answer count. A positive answer that gets no port
stays in its bank (see "Bank") and counts only in the cycle its bit is
written, so a lookup is never complete with a positive bit still to come.
The start bank comes round to every bank within 32 cycles, so a waiting
answer gets a port within 32 cycles. Up to four positive answers of a
cycle never wait, whatever their banks, so an unloaded lookup with up to
four positive lengths keeps the latency of "Latency". A fifth positive
answer in a cycle waits, and its lookup is released one cycle later for
each cycle it waits. A word with bad parity makes every query of its group
positive, and a lookup positive at every length (the worst case of the
1,024-cycle bound) sends 48 positive answers. Such lookups pass at four
positive answers a cycle, well above the one probe a cycle of each probe
lane that takes them.

Ports tied to a fixed group of banks were tried first, and then ports
that ranked every positive answer by a saturated count of the ones ahead
of it. In the synthesis of ``jl_bf`` described under "Cell budget",
reassembly came to 66,727 cells with eight ports of four banks and to
76,283 with the count tree, whose path from the answer registers to the
head pointer missed the clock by 730 ps. With two positive
answers of an unloaded lookup in one group, the lookup left a cycle late,
which ``t_latency`` 20 shows for four ports of eight banks. On the small
public-shaped table of ``t_perf_lookup`` 111 (``BF_WORD_AW`` 6) about 2.3
queries of each lookup test positive, and the waits lowered the rate to
0.978 lookups a cycle at ``LKP_LIMIT`` 24 (target 0.99) with four ports of
eight banks and to 0.9975 with eight ports of four banks. A port for every
bank gave 0.9983.

Records. A lookup's record holds its context (family, prefix, short match
and uncorrectable flag, 92 bits), its queried mask (48), its follower bit
and its span, 143 bits in all. ``k``, the group counts of the
positive-length stage and the lookup's queried count are all functions of
the mask and the follower bit, and are computed again at release. The
reorder slot is not stored either. Lookups arrive with consecutive slots,
so a register holds the head's slot, loaded from the arriving lookup when
the ring is empty and advanced by the number of lookups released, and the
lookup after the head has the next slot. The
records are kept in two stores of 32, the even and the odd lookups in the
order they were stored, each with a write pointer and a one-hot read
pointer. The head lookup and the one after it are always in different
stores, so each store needs one 32-way read select, where one store of 64
records would need two 64-way selects. The ring holds at most 64 lookups,
because each takes at least one entry, so neither store can overflow. A
head-parity bit tells which store holds the head, and it changes when one
lookup is released and stays when two are.

Release. Arrival is one lookup a cycle, so release must be able to run
faster, or every cycle in which the head waits for an answer would be lost
for good and the backlog would grow to whatever the credits allow, which is
latency. Reassembly therefore releases the head and the lookup after it in
the same cycle when both are complete. Their reorder slots are consecutive,
so one is even and one odd. ``jl_prb`` takes a lookup on each lane's own
port (``bf_prb0_*`` for even slots, ``bf_prb1_*`` for odd ones), and
``jl_rob`` takes lookups with no positive length on two ports split the
same way (``bf_rob0_*`` and ``bf_rob1_*``). Each lookup therefore has its
own port whatever the other one does, and the pair leaves whenever both are
complete. The head's first entry is a one-hot pointer into the ring, and
the first entry of the lookup after it is that pointer turned by the
head's span. The head and the lookup after it lie in the six entries from
the head pointer. Their counts after the negative answers and their
positive bits are selected by the pointer, and every answer's tag is
compared with their entry numbers, all in parallel with the port pick. A
candidate entry is complete when its remaining count equals the number of
ports that write into it this cycle, and a port's write into it is an
AND-OR of the port's pick with those compares. The spans then choose the
candidates of the head and of the lookup after it, so the release and the
pair come a few gates after the pick, and both possible next head pointers
are formed before the pair is known.

A lookup with no positive slot goes to ``jl_rob`` from the release
register. A lookup with a positive slot takes one more stage: the release
register holds its positive slots in rank order (three entries of
sixteen) and its queried mask, and the positive-length stage of its port
counts the queried lengths in each group of eight, sums the counts of the
groups above each group, and sets bit ``i`` of ``bf_prb*_pos`` when length
``17 + i`` is queried and the slot of its rank is positive. Storing the
ranks of every lookup instead would cost 288 bits a record. A follower
takes the positive slots of the lookup released just before it, which is
its leader, and goes to the other probe port or, with its leader, to
``jl_rob``; when the leader is released in the same cycle or is still in
its positive-length stage, the follower takes the value that stage
produces. A lookup with no query that is not a follower and arrives at an
empty ring goes to the release register in its allocation cycle and takes
no record. The release
ports carry different slots in a cycle, and ``jl_rob`` stores each result
by slot, so a lookup sent to ``jl_rob`` may arrive a cycle before an older
one sent to ``jl_prb``. The release register returns the span of each
released lookup as entry credits, and a follower's probe-work credits as
given in "Credits".

Identical lookups
~~~~~~~~~~~~~~~~~

Back-to-back lookups of one flow are common, and a stream of one address
whose /16 has three lengths in one bank would need three reads of that bank
per lookup. A lookup therefore borrows the filter answers of the lookup
that arrived just before it (the leader) when all of the following hold:

* both have the same family and the same non-empty queried-length mask,
* their prefixes agree on the top L bits, where L is the longest queried
  length,
* no engine write request was up in any cycle from the leader's acceptance
  to the follower's acceptance, both included.

``jl_req`` computes ``req_bf_same``: bit ``i`` is set when the family
matches the previous accepted lookup, the prefixes agree on their top
``17 + i`` bits, and the previous acceptance and this one lie in a quiet
interval. The quiet flag is a register set at each acceptance and cleared
in any cycle in which ``upd_idx_op_req``, ``upd_bf_wr_req``,
``upd_bf_init_req``, ``upd_prb_req`` with ``upd_prb_write`` set, or
``upd_prb_init_req`` is high. ``jl_bf_pack`` keeps the previous lookup's
queried mask and marks the lookup a follower when the masks are equal and
non-zero and ``same`` covers every queried length. A follower issues no
query, has no pending slot, and when it reaches the head of reassembly it
is released with the positive set of the lookup released just before it,
which is its leader. The quiet flag and the previous queried mask reset to
zero, so the first lookup after a reset never follows. Followers chain: in a stream of identical lookups only
the first issues queries. The query statistic counts a follower's lengths
as queries, answered by its leader's reads. Followers borrow filter
answers only, and every lookup of the stream still probes the hash table.

Why this cannot produce a third answer. A request level is high from
before the unit's RAM write until after its ``done``, so a cycle without
any of the five levels high has no on-chip engine write. For a chain
leader, followers 1 to n, no such write happened between the leader's
acceptance and the last follower's acceptance. Every filter read of the
leader happens after the leader's acceptance. A read before the follower's
acceptance therefore returned what a read at the follower's acceptance
would have returned, and a read after it falls inside the follower's own
lifetime, which ends after the leader's. So the follower's answer is built
from the index entry, filter words and hash buckets as they stood at
times within its own lifetime, as for any other lookup. The fence bounds
that lifetime to at most one command's writes, and the write orders keep
every valid hash entry covered by its mask bit and filter bits at every
instant, so each partial view gives the answer before or after that
command. The rule is conservative: an index walk or a bucket write keeps
the next lookup of a stream from borrowing even when it touches another
/16 or bucket, and the stream then issues queries for one lookup.

Sizing
~~~~~~

The slot count, ring, lane depth and bank queues are sized from the rates
that the stage must carry, measured in ``dv/unit/bf`` at the full word
count: a stream drawn from the measured distribution of queried lengths of
the public-shaped route table at 0.99 lookups a cycle or better, a run of
32-length lookups at 0.5 or better and a run of 48-length lookups at 0.33
or better.

Slots. The stream carries the mean query count a cycle. On the
public-shaped table that mean is about 10 to 20 (IPv4 lookups about 6 to
11, IPv6 about 20 to 40), and the rate a cycle is at most the slot count
over the mean. Sixteen slots give at most 0.8 on the densest spread, and 32
give 1.6 to 3, so 32 slots leave room for bank conflicts.

Banks. Each bank answers one query a cycle. At a mean of ``m`` queries per
lookup and one lookup a cycle, each bank gets ``m / 32`` queries a cycle:
0.3 to 0.6 on the mixed stream, and 0.5 for runs of 32-length lookups at
0.5 or 48-length lookups at 0.33. A 48-length run can reach at most 0.67,
where every bank is busy every cycle. In one cycle the 32 lane heads, spread
over 32 banks, put three or more queries on 8% of the banks (Poisson with
mean 1). With each port taking one head of its half of the lanes, each port
sees a mean of 0.5 heads, and about 6.8 of 32 heads a cycle are turned away
on average. A turned-away head only waits in its lane, so the banks take
about 25 queries a cycle, still well above the mean.

Lanes and ring. The lanes hold the query credits, and every accepted
lookup holds its whole reservation until its surplus returns, six cycles
(see "Credits"). At one lookup a cycle with 30% IPv6 that is about 6 x
(0.7 x 16 + 0.3 x 48) = 154 credits, and an all-IPv6 stream needs 6 x 48 =
288. Little's law adds the queries that wait in the lanes and banks: the
mean count times their wait, which grows quickly as the banks' load nears
one query a cycle. The ring holds, by the same law, one to three entries a
lookup for the same 7 cycles of reservation plus the lookup's time in the
stage, about 10 cycles.

Release. Arrival is one lookup a cycle, so a release that runs at one
lookup a cycle keeps every cycle in which the head is incomplete as backlog
for good, and the backlog grows until the credits stop intake. The lookups
then wait in the stage for as many cycles as the credits allow, which a
median of 24 cycles for the whole block cannot take. Releasing up to two a
cycle lets the backlog drain after each such cycle.

The route generator's public-shaped table gives a mean of 18.3 queried
lengths per lookup, with 12% of lookups at none and 13% at 46
(``dv/tests/cases/queried_lengths_public.txt``), so each bank gets 0.57
queries a cycle at one lookup a cycle. A cycle model of this design
(queues, ports, room lag, release, both credit pools, the front end's four
cycles and the register stages of the credit returns) was run before the
RTL on that distribution, with these results (lookups per cycle, and the
model's median cycles from acceptance to release, which leaves out the
release register and positive-length stage). The first three rows return
lane credits without delay, the others with the three cycles of the RTL.

.. list-table::
   :header-rows: 1

   * - release a cycle, queue, lane rows, entries x slots, ports
     - public-shaped
     - median
     - 32-length run
     - 48-length run
   * - 1, 6, 10, 64 x 8, any lane
     - 0.962
     - 16
     - 0.68
     - 0.46
   * - 1, 6, 16, 128 x 8, any lane
     - 0.998
     - 23
     - 0.70
     - 0.48
   * - 2, 6, 16, 128 x 8, any lane
     - 0.999
     - 13
     - 0.70
     - 0.48
   * - 2, 6, 14, 64 x 16, lane parity
     - 0.990
     - 13
     - 0.68
     - 0.46
   * - 2, 6, 16, 64 x 16, lane parity
     - 0.996
     - 13
     - 0.68
     - 0.46
   * - 2, 6, 18, 64 x 16, lane parity
     - 0.998
     - 14
     - 0.69
     - 0.46
   * - 2, 8, 14, 64 x 16, lane parity
     - 0.996
     - 13
     - 0.72
     - 0.48

A release of one lookup a cycle needs large pools for the rate and then
pays ten cycles of median latency for them. With two a cycle, sixteen
slots an entry halve the record storage of the ring at no cost in rate.
The lanes and bank queues hold every waiting query, at about 3.5 cells a
stored bit in the lanes and 8 in the bank queues, so their sizes trade
rate against the cell cap. We take two ports a bank by lane parity,
six-entry queues, sixteen lane rows and 64 entries of sixteen slots.

Bank load. Because every route of one /21 and length sits in one bank (see
"Bank choice"), a busy /21 raises the route load of its bank and with it
its false-positive rate. A false positive costs one hash-table probe,
which compares the full key, so the answer never changes, only the work. We
estimated the cost on the public-shaped table with a script that is not a
make target and not in the repository. It draws the full-size table as the
table builder does (``route_lengths_public.txt`` with its spread lines, 70%
nesting, 98.2% of 524,288 routes placed), gives each route above /16 its
bank from the default seed matrix, and takes each bank's false-positive rate
as that of 4,096 64-bit words with six bits a route and Poisson word loads.
It then draws 30,000 lookups as ``t_perf_lookup`` does (either family with
equal chance, 85% under an installed route of the family) and predicts
their probes per matching lookup with equation (3), as ``t_perf_lookup``
does (see ``verification.rst``). That counts a false positive only for a
query longer than the lookup's match, because the probes go longest first
and stop at the match, so a positive below it costs nothing. The same
script also gives the bank from the /16 alone (rows 43 to 47 fixed at zero
and ``f(L) = L[4:0]``) for comparison. Three draws of the table gave the
loads, and the first draw the lookup figures:

.. list-table::
   :header-rows: 1

   * - figure
     - random bank
     - bank from /16 and length
     - bank from /21 and length
   * - routes above /16 per bank (mean about 15,660): busiest
     - mean
     - 1.48 to 1.69 times the mean
     - 1.06 to 1.10 times the mean
   * - false-positive rate of the busiest bank
     - 0.00325
     - 0.0119 to 0.0181
     - 0.0039 to 0.0045
   * - false-positive rate of the least loaded bank
     - 0.00325
     - 0.0016 to 0.0018
     - 0.0027 to 0.0029
   * - false-positive rate per negative query, over the drawn lookups
     - 0.00325
     - 0.00346
     - 0.00326
   * - hash probes per matching lookup, predicted
     - 0.9438
     - 0.9453
     - 0.9438
   * - mean of a lookup's largest count of queries in one bank
     - (not estimated)
     - 1.28
     - 1.77
   * - the same, over the 69% of lookups that query a length of 17 to 20
     - (not estimated)
     - 1.50
     - 2.20

With the bank from the /16 the busiest banks were those of the largest IPv6
/16s, whose /48s alone hold 4,000 to 9,000 routes. Prefix bits 16 to 20
spread those over 32 banks, so the false-positive cost is now that of
random banks. The queries a cycle of the busiest bank were not estimated
again.

The price is the own contention of the lengths 17 to 20. A lookup of the
public-shaped table that queries any of them (69% on the first draw) has on
average 2.20 queries in its fullest bank, against 1.50 when only its
lengths of 21 or more are counted, and every further query in one bank
adds a cycle to the lookup's time in the stage (see "Latency"). Over all
lookups the mean rises from 1.28 to 1.77. The total load on the banks does
not change. The cycle model above drew its banks at random and was not run
again for this choice. The rate and the median with it will come from
``t_perf_lookup`` and ``t_perf_update`` (``make perf``).

A /16 with very many routes at one length was the worst case of the bank
from the /16. An IPv4 /16 can hold 65,536 /32s. The same script with such a
/16 in place of 65,536 other routes of the public-shaped table (one draw)
put 78,951 routes in one bank with the bank from the /16, which tests
positive for 35% of its negative queries, and 52% of the lookups had a
query there. The predicted probes per matching lookup were 1.007. Counting
a false positive for every query in that bank, whether or not it is longer
than the lookup's match, gives 1.18 instead on the same draw. That count
overstates the work, because the lookups of the dense /16 itself match at
/32 and most queries of the others are not longer than their match. With
the bank from the /21 the same table puts at most 16,510 routes in a bank
(1.05 times the mean, rate 0.0039) and predicts 0.9474 probes per matching
lookup, against 0.9473 with random banks.

The worst case is now one /21 with very many routes at one length. An IPv4
/21 holds at most 2,048 /32s, which a bank carries easily. An IPv6 /21 can
hold far more, and a table of only IPv6 /48s under one /21 would put every
route in one bank, where every query would test positive, with its counters
saturated. Answers stay correct, because each positive is a probe that
compares the full key. Only lookups of that /21 or of the others whose
queries share the bank pay the extra probes, and the probe-work credits and
the 1,024-cycle bound already allow every queried length to be positive
(``t_eq4_bound``). The hash table is not affected, because its bank and
bucket bits come from the full key.

Latency
~~~~~~~

An unloaded lookup takes 6 cycles from ``idx_bf_valid`` to
``bf_prb0_valid`` or ``bf_prb1_valid`` when no two of its queried words
share a bank, and one more cycle for each further query in one bank. A
lookup whose queries all test negative reaches ``bf_rob0_valid`` or
``bf_rob1_valid`` in 5, and one with no query in 2.

.. list-table::
   :header-rows: 1

   * - cycle
     - step
   * - t
     - ranks, lane select, pack register
   * - t+1
     - lane heads, same-bank order, staging register
   * - t+2
     - bank pick, RAM read
   * - t+3
     - test, answer register
   * - t+4
     - reassembly update and release, release register (``bf_rob0_*``,
       ``bf_rob1_*`` out of it at t+5)
   * - t+5
     - positive lengths, output register
   * - t+6
     - ``bf_prb0_valid`` or ``bf_prb1_valid``

Against the previous design a lookup that probes pays one cycle, for the
positive-length stage, and the pack register costs nothing, because it
takes the place of the old window register.

Full queues
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - queue
     - when full
   * - lanes (32 x 16)
     - never overflow: ``jl_req`` admits a lookup only with 48 free query
       credits
   * - reassembly (64 entries)
     - never overflows: ``jl_req`` admits a lookup only with 3 free entry
       credits
   * - bank queue (6)
     - the lane head waits
   * - answers (1 a bank)
     - the bank does not read until at most one answer remains and its
       answer register is free
   * - positive ports (4, open to every bank)
     - the positive answer stays in its bank's answer register, and the
       bank answers nothing else until a port takes it
   * - record stores (2 x 32)
     - never overflow: each stored lookup takes at least one of the 64
       entries, and the stores take even and odd lookups in turn
   * - probe-work return (127 a cycle)
     - the excess waits in the carry
   * - repair report (1 a bank, queue of 4)
     - the word is reported again at its next read
   * - error log (1 a cycle)
     - further errors of the cycle counted in ``bf_err_drops``

Parity
~~~~~~

A read with bad parity is one error, raised once, in the cycle the word
leaves the RAM. The answers of its group all test positive, also those
answered from the held word later, but they raise nothing more. The error
of the lowest-numbered bank is logged on ``bf_err_valid``, and the other
errors of the same cycle are counted on ``bf_err_drops`` (6 bits), which
``jl_csr`` adds into the parity errors at 0x180 and the unlogged errors at
0x18C.

For repair, each bank has one pending report (word address). A bad read
fills it when it is empty, and a round-robin pick moves one pending report
a cycle into the 4-entry queue to ``jl_upd``. A bad read that finds its
bank's report taken by another word is not queued. The word is still bad,
and every read of it answers positive and is reported again, so it is
queued at a later read. A word that is never read again is never repaired,
and no lookup uses it. The queue itself never drops. A word can be queued
twice, and the engine then rewrites it twice from the same counters.

Cell budget
~~~~~~~~~~~

The filter stage must stay at 350,000 cells or fewer at full size
(``BF_WORD_AW`` 12). The shares below were set before the RTL, from the
measured cost of the previous design's parts (its input buffer took 3.7
cells a stored bit, a four-entry bank 1,840 cells, a 48-way select of 53
bits about 1,560 cells). The measured column is the synthesis of ``jl_bf``
alone at full size with the parts kept as units (``tools/synth.tcl`` with
``SYNTH_TOP=jl_bf`` and the parts in ``SYNTH_UNITS``). The stage missed its
cap, most of all in reassembly, where the answer decode onto 1,024 slots,
the records and the head judged at every entry came to twice the share,
and in the lanes, at 3.9 cells a stored bit. The table gives that
measurement of the previous design.

The reworked reassembly was synthesized the same way, with ``make synth
TOP=jl_bf UNITS="jl_bf_pack jl_bf_lanes jl_bf_issue jl_bf_bank jl_bf_reasm
jl_bf_perr"``, in two of the port layouts of "Reassembly": 66,727 cells
with eight ports of four banks (stage 373,797) and 76,283 with the count
tree (stage 380,629). In both, the records, the positive bits and the entry
counts take about 36,000 cells in flip-flops, their output inverters and
their load multiplexers, 2.9 cells a stored bit. The first-and-last ports
now in the RTL have not been synthesized with the parts kept as units. The
full-size synthesis of the block (``make synth``, revision 18b61ac) puts the
whole stage at 382,845 cells, over the cap. The table's rows for pack,
lanes and issue are from the stage alone with the previous reassembly, and
its reassembly row from the previous design, so its total is not the
stage of this revision.

The reworked reassembly was estimated at about 50,000 cells: the entry
counts with the 6-bit decode of each answer port and the per-entry count
over 32 ports (about 12,000), the 1,024 positive bits and their ports
(about 6,000), 64 records in two stores of 32 with one read select each
(about 27,000), and the release register with two positive-length stages
(about 6,000). The counts per entry replace a decode of 32 tags onto 1,024
slots, and the two stores replace two 64-way selects of 190-bit records.

.. list-table::
   :header-rows: 1

   * - part
     - budget (cells)
     - measured (cells)
     - main cost
   * - pack
     - 65,000
     - 45,293
     - ranks, compaction of the hashes into rank order and the turn by w,
       pack register of 64 queries and the record
   * - lanes
     - 105,000
     - 131,262
     - 32 x 16 x 63 bits in even and odd halves, two writes and one read a
       lane, pack register bypass, head bank registers, oldest position
   * - issue
     - 40,000
     - 50,172
     - order of 32 heads, heads cleared by the order, 64 ports x 16 sources
       x 58 bits by bank, staging
   * - banks (32)
     - 75,000
     - 78,500
     - about 2,450 a bank: six-entry queue, age order, word compare, held
       word, one tester
   * - reassembly
     - 55,000
     - 120,347
     - entry counts and 32 answer ports decoded onto 64 entries, 1,024
       positive bits through four ports, 64 records in two stores, release
       of two, two positive-length stages
   * - parity and top
     - 10,000
     - 5,697
     - parity log and reports, credit sums, statistics, engine ports, 128
       RAM macros
   * - total
     - 350,000
     - 425,070
     -


Update engine
-------------

``jl_upd`` executes commands in arrival order. For each command it settles
the outcome from its reads before it writes anything: the bad-command
checks, the two candidate buckets (exists, not found, ECC), the relocation
search, and the counter beats it will change. It writes the counters it
must write before any on-chip write for an insert, and after invalidating
the entry for a long delete. Then it performs the on-chip writes in the
order below, each acknowledged before the next.

.. list-table::
   :header-rows: 1

   * - command
     - on-chip order
   * - insert, long
     - filter word; mask bit (always set, whatever the count); hash entry
       (after relocations)
   * - delete, long
     - invalidate the hash entry; counter writes; mask bit cleared if the
       count reached 0; filter word
   * - insert, short
     - hash entry (after relocations); index walk
   * - delete, short
     - covering route found by probing lengths L-1 down to 0; index walk;
       invalidate the hash entry
   * - modify
     - hash entry rewritten in place; for a short route, index walk
   * - clear entry
     - the entry, if it reads uncorrectable

A route counts as installed while its hash entry is valid, and it has its
filter bits and mask bit throughout that time. A new filter word is
computed from the 64 counters of its beat, a bit set when its counter is
nonzero. The engine never reads filter words.

Fence. Before a command's first on-chip write the engine waits until every
lookup accepted before the previous command's last on-chip write has its
result in ``jl_rob``. It keeps a snapshot of ``rob_upd_pending`` taken
after that write and ANDs it with ``rob_upd_pending`` every cycle, so a
slot that completes leaves the snapshot for good.

Relocation. Insert reads both candidate buckets. A free way takes the
entry. Otherwise the engine searches breadth first: from each full bucket
it follows all four entries to their other buckets, up to ``KICK_LIMIT``
moves deep (at most 3, 2 + 8 + 32 + 128 = 170 buckets), never visiting a
bucket twice, and stops at the first bucket with a free way. The chain is
then executed from the free end backwards: each entry is copied to its
other bucket before its old way is overwritten, so a lookup, which reads
both of a key's buckets in the same cycle, always finds it. An entry with an
uncorrectable error is treated as occupied and never moved. If no free way
is found nothing has been written and the status is TABLE_FULL.

Counter memory. Single-beat reads and writes, one ID. A read that matches
an outstanding write waits for its response. Each beat a command changes is
read and written once, even when several of the route's six filter bits
share a word.

Modules. ``jl_upd`` itself only connects the engine's steps, one module
each. Most steps load their registers in particular states of the
sequencer, so the state codes are kept in ``rtl/include/jl_upd_states.vh``
and included where they are decoded. A register belongs to the step that
loads it. For example ``upd_state_q`` is in ``jl_upd_seq``, while the fence
snapshot ``upd_snap_q`` is in ``jl_upd_cmd`` beside the status word.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``jl_upd_cmd``
     - command intake and fields, the bad-command checks, the status word,
       the statistics outputs and the fence snapshot
   * - ``jl_upd_seq``
     - the sequencer: outcome decisions, write order, the request flags of
       the index, filter and bucket ports, initialisation, and the start and
       end of background jobs
   * - ``jl_upd_fix``
     - choice of the next job, and the retry slot and mask of index repairs
   * - ``jl_upd_loc``
     - the key (the route, or a shorter length during the covering search)
       and its hash in ``jl_upd_key``, the compare of both candidate buckets
       in ``jl_upd_match``, the bucket, filter word and counter addresses,
       the way to write and the covering route
   * - ``jl_upd_reloc``
     - the relocation search and its execution
   * - ``jl_upd_beat``
     - the counter memory reads and writes of a command or job, the beats
       read, and the counter arithmetic in ``jl_upd_cnt``
   * - ``jl_upd_mem``
     - the AXI4 master of the counter memory, its read-after-write order,
       the zeroing bursts of initialisation and the memory error records
   * - ``jl_upd_port``
     - the request fields of the index, filter and bucket ports, and the
       hand-over of the bucket port to the relocation unit while it runs

Index repair
------------

An index entry that reads with an uncorrectable error cannot be corrected
from its check bits, but everything it holds can be derived again from state
the engine owns. Its mask is the set of nonzero length counts of its family
and /16 in counter memory, and its short part is the longest route of length
16 or less that covers the /16, which the hash table holds. The engine
rebuilds such an entry between commands and writes it back whole, in the way
it rewrites a filter word with bad parity. Until then every lookup under the
/16 is answered with the error flag.

Detection and the report queue
   ``jl_idx`` reports every uncorrectable read of an entry by a lookup, and
   by a walk or mask update, as (family, /16) into a valid/ready queue of
   four (``idx_upd_bad_*``, in ``jl_idx_bad``). At most one report enters
   per cycle: of the lookup's, lane 0's and lane 1's, in that order, the
   first that is not already queued. A report equal to one already queued
   is not queued again, so a stream of lookups to one bad /16 takes one
   place. A report that finds the queue full, or loses to another in the
   same cycle, is dropped. It is not lost for good: the entry stays
   uncorrectable, and the next lookup or walk that reads it reports it
   again. An entry that is never read again affects no answer. The error
   record is logged as before, whether or not the report is queued. INIT
   empties the queue, since every entry is rewritten.

Choosing the next job
   The engine has two kinds of background job, the rewrite of a filter word
   reported with bad parity and the repair of an index entry. It starts one
   only from its idle state, never inside a command, so no command's writes
   fall between a job's reads and its write. ``jl_upd_fix`` makes the choice
   in the idle state:

   #. Initialisation, when requested, goes first.
   #. A waiting command goes next if a background job has run since the
      last command was accepted (``job_yield_q``).
   #. Otherwise a background job runs if one is available. When both kinds
      are, they take turns (``job_turn_fix_q``).
   #. Otherwise the waiting command is accepted.

   So while a command waits, at most one background job runs before it, and
   neither kind of report can hold off the other or the commands, however
   fast the reports come. A command that arrives during a job waits for it
   to finish, which ``s_cmd_tready`` shows. A repair is taken from the retry
   slot when its wait has run out, otherwise from the head of the queue. A
   queued report of the entry in the retry slot is popped and discarded.

   A parity report of the word that was rewritten last, arriving within
   ``JL_FIX_RETRY_WAIT`` (1,024) cycles of the end of that rewrite, is also
   popped and discarded. ``jl_bf`` keeps refilling its queue while a bad
   word is read, so such a report was most likely made before the rewrite
   landed. If the word really went bad again, for example with a stuck bit,
   its queries stay positive, which costs probes but never an answer, and it
   is rewritten at the next report after the window.

Steps of a repair
   #. Check. Index op CHECK reads the entry. If it reads without an
      uncorrectable error the report is stale, because a repair or INIT
      rewrote the entry after the report was made, and the repair ends
      there without a write.
   #. Mask. The engine reads the length counts of the (family, /16), ``n``
      single beats at ``LCNT_BASE + 256 * (family * 65536 + top16) + 32 *
      k``, with ``n`` 2 for IPv4 (lengths 17 to 32) and 6 for IPv6 (17 to
      64), up to four outstanding. Mask bit ``8k + j`` is set when count
      ``j`` of beat ``k`` (bits ``32j+31:32j``) is nonzero. The reads come
      first because a counter memory error then ends the repair before the
      long search.
   #. Short part. The engine runs the covering search of a short delete
      with the key (family, L, top16 followed by zeros) at L = 16, 15 down
      to 0, reading both candidate buckets at each length. The first length
      with a clean match gives (valid, L, next hop). No match down to 0
      gives the empty short part (valid 0, length 0, next hop 0).
   #. Fence. As before a command's first on-chip write, the engine waits
      until every lookup accepted before the previous on-chip write has its
      result.
   #. Write. Index op WRITE writes the entry whole: the short part from
      step 3 and the mask from step 2, with fresh check bits. Its lane
      reads the entry first, like any walk, but the read data is ignored
      (even when uncorrectable); the read only keeps the lane's RAM cycles
      in the same pattern as a walk.
   #. Snapshot. The fence snapshot is retaken after the write, as after a
      parity rewrite, and ``upd_stat_rebuild`` pulses.

Errors and retry
   A repair fails, and writes nothing, when a length-count read returns
   SLVERR or DECERR, or when a length in the search has no clean match and
   an uncorrectable entry in either bucket. That entry might hold the route
   of that length, and a rebuilt short part could then give a wrong next hop
   without the error flag, so we leave the index entry bad. The memory error
   is logged by ``jl_upd_mem`` and sets MEM_ERR and CNT_STALE, and the hash
   entry is logged by ``jl_prb`` as for any engine read. The failed entry
   goes to the one-entry retry slot, and its repair starts again
   ``JL_FIX_RETRY_WAIT`` (1,024) cycles later. The wait keeps a persistent
   error, such as a hash entry that only Clear entry can mend, from taking
   the engine away from commands. If the slot is already taken, the failed
   entry is dropped and is reported again on its next read. A mask is never
   written from a failed read, because the write step is reached only when
   all ``n`` responses were OKAY. INIT clears the retry slot.

What a lookup sees
   Before the write the entry reads uncorrectable. The lookup gets short
   valid 0 and an empty mask from ``jl_idx``, is answered with the error
   flag, logs a record and, unless a report of the entry is already queued,
   reports it. The write is one RAM write of the whole word, and a lookup
   whose index read comes after it sees the rebuilt entry. No command runs
   between the check and the write, so the counts and buckets read are
   those of the current table. The short part is then exactly what the
   commands would have left, and the mask has a bit for every length with a
   route, plus bits of counts left too high by counter memory errors, which
   the specification allows. The engine's own reads of the entry (CHECK and
   the read of WRITE) are neither logged nor reported again.

Bound from detection to repair
   Take a report that reaches an idle engine with the queue otherwise empty,
   no command arriving, no error during the repair, and no on-chip write in
   the 1,024 cycles before, so the fence is already clear. From the cycle
   the lookup's error record leaves ``jl_idx`` to the cycle of the RAM
   write, the repair takes at most

   ``T = 3 + T_check + T_mask(n) + 17 * T_len + 1 + T_write``

   .. list-table::
      :header-rows: 1

      * - term
        - bound (cycles)
        - what it covers
      * - ``3``
        - 
        - report into the queue, job choice
      * - ``T_check``
        - ``8 + W``
        - op request, one lane read, decode, ``done``
      * - ``T_mask(n)``
        - ``2n + ceil(n/4) * (M + 1) + 3``
        - ``n`` reads, one address every two cycles, four outstanding
      * - ``T_len``
        - ``18 + 2B``
        - key hash (4), two bucket reads (``6 + B`` each), compare and
          decision
      * - ``1``
        - 
        - fence, already clear
      * - ``T_write``
        - ``10 + 2W``
        - op request, lane read, decode, queued write

   ``M`` is the counter memory latency, from the cycle of the read address
   handshake to the cycle of its data handshake. ``W`` is the wait for a
   cycle of the entry's index RAM that no lookup uses, 0 without lookups to
   that RAM and at most ``JL_HOLD_WAIT + WRITE_SHARE + 3`` under full lookup
   traffic to it. ``B`` is the wait for a hash-table bank, at most
   ``JL_HOLD_WAIT`` (16). Without lookups and with M = 10, an IPv4 entry is
   rewritten within ``3 + 8 + 18 + 17 * 18 + 1 + 10 = 346`` cycles and an
   IPv6 entry within 365. Each report queued ahead adds one repair, a
   waiting command or parity rewrite adds its own time, and a fence still
   open after a recent write adds its wait, at most the 1,024-cycle lookup
   bound.

   A simulation of the whole block with a counter memory of M = 102, whose
   run is not part of the test suite, gave these times for entries without
   any short route, so that the search went down to /0: 432 cycles for IPv4
   (bound 437) and 534 for IPv6 (bound 549). The search took exactly 18
   cycles per length and the IPv4 mask reads 108. The top-level repair test
   is to check the bound in the test suite.

Latency and timing as built
---------------------------

An unloaded lookup with one probe takes 15 cycles from acceptance to
``m_rsp_tvalid``, with the stages below, and each further probe of the same
lookup adds 3 cycles. A lookup with no positive length spends one cycle in
``jl_rob`` after ``bf_rob0_valid`` or ``bf_rob1_valid`` and takes 10
cycles, or 7 when its index entry has no mask bit set. ``t_latency``
(``make test``) measured 15, 18 and 21 cycles for one, two and three probes
and 7 and 10 cycles without a probe, for both families. The previous filter
stage took one cycle less for a lookup that probes. The probe and release
rows are also checked cycle by cycle by the unit testbenches
``dv/unit/prb`` and ``dv/unit/rob``.

.. list-table::
   :header-rows: 1

   * - stage
     - cycles
   * - intake, slot, index read and ECC (filter hashes in parallel)
     - 4
   * - filter packing, lanes and issue, bank queue, filter read and
       test, reassembly and the positive-length stage (an empty bank queue
       is read on arrival, and a lookup leaves in the cycle its last answer
       arrives)
     - 6
   * - probe: key, hash, bank grant, read with raw compare and syndromes
       (cycle 0 to 3 of "Timing of one probe")
     - 4
   * - decision into ``jl_rob`` and the output register
     - 1

Each index RAM is 48 macros (16 rows of 2,048 words, 3 columns) for IPv6
and 32 for IPv4, and its enable, write enable and address would reach every
macro of the RAM. ``jl_idx`` therefore gives enable, write enable and
address a cycle ahead, and the wrapper (``jl_ram_sp`` with ``IN_REG`` set)
registers them with one copy per macro row. A row's copies load only when
the request is for that row, so they differ from row to row, synthesis
keeps them apart, and the pins of idle rows stay still. The walk lanes
already planned their requests a cycle ahead, so for them only the op code
and the decoded mask bit moved into registers. A lookup now reads its RAM
in the cycle after ``jl_req``'s request, and to keep ``JL_IDX_RD_LAT`` at 3
the read word is selected and corrected in the cycle it leaves the macros
(218 ps clock to output), where it used to be registered first. The row of
the read word is selected by AND-OR with one-hot row flags, which load far
fewer gates each than a binary select. The write data comes in the cycle of
the write and drives one macro per row and bit. Each lane copies its queue
head word into a register a cycle ahead, as it does the address, so the
data leaves a flop with no queue select in front of the macro pins.

Synthesis of ``jl_idx`` alone at full size, with the port inputs delayed by
150 ps as a stand-in for the flops of the sending units, gives a worst
slack on ideal clocks of -873 ps before this change (lookup select through
one gate to 49 macro pins) and -101 ps after it (lane write data to 32
macro pins, an unbuffered net). No enable, write enable or address pin is
among the ten worst paths. The synthesis tool's own estimate with buffering
meets the clock in both cases (by 10 ps before, 6 ps after). These runs were
made with the project's synthesis script outside ``make synth``, because a
full-size run of the whole block needed more memory than was available.
The table below is from the last full run, made before the change, and a
layout has not confirmed either.

Synthesis of ``jl_bf`` alone at full size, with the port inputs and
outputs delayed by 150 ps in place of the constraint file's 500 ps, gives
these worst slacks on ideal clocks at the reassembly's own register paths.
The runs used the synthesis script (``tools/``) with the hierarchy
flattened, and read the paths from register to register.

.. list-table::
   :header-rows: 1

   * - endpoint
     - before (ps)
     - after (ps)
   * - ``rob_nh_q`` (paired release result)
     - -289
     - +13
   * - ``ra_head_q`` (head pointer)
     - -369
     - +46
   * - ``ra_last_pos_q`` (follower positives)
     - -206
     - +39
   * - ``rob_valid_q``
     - -170
     - +207
   * - ``ra_rank_q`` (second rank stage)
     -
     - -16

The block as a whole gains 4,114 registers and about 10,000 cells (181,461
to 191,506), most of them the kept ranks. Its worst path in both runs runs
from the filter initialization state into the write data pins of the bank
macros (-1,151 ps before, -1,164 ps after), which this change does not
touch.

With the lane's write word registered a cycle ahead, synthesis of
``jl_idx`` alone at full size, with its ports delayed by 150 ps, shows no
macro write data pin among its 30 worst register
paths, and the lane's word register meets the clock by 125 ps. Its worst
path (-184 ps) runs from a lane's op code register into the row write
enable and address registers of the IPv6 RAM.

The full-size synthesis (``make synth``, revision 18b61ac) of the whole
block with the port budgets gives 698,500 cells (132,551 registers), the
RAM macros included. The synthesis tool's estimate of the layout (wires,
clock tree and buffers) misses the 1,667 ps clock by 283 ps, on the
reassembly path of ``jl_bf``. Its strict report, on ideal clocks with
wires by fanout and no buffering, gives these worst slacks per unit at the
slow corner. Because the reassembly path is out of reach, synthesis aims
at what is in reach for the whole clock, so the other units' figures are
weaker than they would be alone. Each unit's layout is the sign-off of its
own paths (see the README).

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - worst slack (ps)
     - path
   * - ``jl_req``
     - 22,622
     - +102
     -
   * - ``jl_idx``
     - 13,583
     - -7
     - the initialisation flag to the write data of an index RAM
   * - ``jl_bf``
     - 382,845
     - -593
     - the reassembly's turn register (``ra_turn_q``) to the head pointer
       (``ra_head_oh_q``)
   * - ``jl_prb``
     - 154,914
     - -222
     - the head register through the give-way compares of a lane to its
       ``inflight`` flags
   * - ``jl_rob``
     - 27,708
     - -29
     - a lane's fall-back valid in ``jl_prb`` to the head register
   * - ``jl_upd``
     - 61,090
     - +18
     -
   * - ``jl_csr``
     - 35,733
     - -30
     - the error log's free count to its overflow count

``jl_bf`` is over its cap of 350,000 cells. The layout of ``jl_prb`` at the
reduced table size meets the clock on every path, the one into the
``inflight`` flags included (worst slack +27 ps at WC).

Synthesis of ``jl_bf`` alone at full size with the port budgets of
``syn/jl.sdc`` (the synthesis script ``tools/synth.tcl`` with the settings
of ``make synth``, ``SYNTH_TOP=jl_bf`` and ``jl_bf_pack``, ``jl_bf_lanes``,
``jl_bf_issue``, ``jl_bf_reasm`` and ``jl_bf_perr`` in ``SYNTH_UNITS``)
gives these worst slacks for the front end of the filter stage. The strict
figures are on ideal clocks without buffering. The "before" column is the
filter stage before the changes of "Lanes", "Issue" and "Engine writes",
and "now" is the current RTL. The whole of ``jl_bf`` came to 441,087 cells
(75,733 registers), against 424,210 before, most of the growth in the
lanes' pack register bypass. The figures other than the script's own worst
paths come from timing the written netlist again with the same
constraints. The synthesis tool's estimate of the layout was not obtained
for the current RTL.

.. list-table::
   :header-rows: 1

   * - path
     - strict before (ps)
     - strict now (ps)
   * - lane state to the issue stage (room counts before, staging now)
     - -256
     - +138
   * - ``idx_bf_mask`` through the counts to the entry-credit surplus
       (``bf_req_ecredit_ret``)
     - (not read)
     - -345
   * - ``idx_bf_mask`` through the compaction to the pack register
     - -489
     - -322
   * - ``idx_bf_mask`` through the count to the stream position register
     - -489
     - -230
   * - ``req_bf_*`` through the pack logic
     - -287
     - -304
   * - engine write data to the RAM pins
     - -523
     - (not read)
   * - ``bf_stat_bypass``
     - (not read)
     - +134
   * - ``bf_upd_perr_*``
     - -139
     - +323

The pack logic still misses the strict report. The stream position and the
probe-work surplus are now summed for both families from their own counts
and picked after the adders, which took the stream position from -489 to
-230 ps. The worst pack paths are now the span, formed from the count, into
the entry-credit surplus, and the compaction into the pack register. The
statistic and the repair reports leave ``jl_bf`` from registers.
Reassembly (-267 ps strict) is not part of this change.

Resets and errors
-----------------

There is one clock and one active-low reset, asserted asynchronously and
released through ``jl_rst_sync``. Reset clears all control state but not
the RAMs. SECDED corrects single-bit errors on every read and flags double
errors. A bad filter parity makes the query positive, is logged, and the
word is rewritten from its counters between commands. An uncorrectable index entry is
rebuilt from the length counts and the hash table between commands (Index
repair).
