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
     - intake, reorder-slot allocation against 128 credits, probe-work
       credits, index address, filter hashes for every candidate length,
       the same-lookup compare, held intake cycles for the engine
   * - ``jl_idx``
     - the four index RAMs (IPv4 and IPv6, even and odd /16), SECDED
       correction, and the engine's walk port
   * - ``jl_bf``
     - packing of the queried lengths into eight slots, query issue, 32
       filter banks with coalescing queues, reassembly of each lookup's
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
``rtl/include/jl_defs.vh``.

Lookup path
-----------

A request is accepted when ``jl_req`` has a free reorder slot, lookups are
enabled, the filter stage's input buffer has room and the probe-work pool
holds the family's candidate count (16 or 48). The slot is the request's
sequence number modulo 128, and the tag and family are written into
``jl_rob`` at acceptance, so neither travels down the pipe.

The front end is fixed-latency and never stalls. The cycle after acceptance
``jl_req`` issues the index read, and ``JL_IDX_RD_LAT`` (3) cycles later
``jl_idx`` presents the corrected entry to ``jl_bf``. In the same cycles
``jl_req`` computes the filter part (hash bits 52:0) for all 48 candidate
lengths with one prefix-XOR network. H3 is linear, so the hash at length L
is a fixed term for (family, L) XOR the running XOR of the seed rows of the
set prefix bits among the first L. The descriptor reaches ``jl_bf`` in the
same cycle as the index result.

``jl_bf`` packs the hashes of the lookup's queried lengths into sixteen
slots as it arrives, so the input buffer holds 53 bits a query instead of
48 hashes. A lookup with more than sixteen queried lengths gets its hashes
again from ``jl_req`` for each further pass of eight. A lookup identical
to the one before it issues no query and takes that lookup's positive
lengths. The issue stage sends each slot to its bank, up to two a bank per
cycle. Each bank reads one word a cycle, the read answers every query
waiting in the bank for that word, and the bank hands the answers to
reassembly one a cycle. A query is positive when all six of its bits are
set or the word's parity is bad. Reassembly holds 16 entries in arrival
order and releases the oldest lookup once none of its slots is pending. A
lookup with no positive length, or with an uncorrectable index entry, goes
straight to ``jl_rob``. The section "Filter stage" below gives the details.

``jl_prb`` keeps the context of every lookup with positive lengths by
reorder slot. Lane 0 serves even slots and lane 1 odd slots. Each cycle a
lane picks its oldest ready lookup (the age pick is split over two
registered levels), hashes its longest remaining positive length and
requests both banks of the probe. A probe runs only when it gets both banks
in the same cycle. The eight entries are corrected and compared with the
key. A clean match ends the lookup. Otherwise the length is dropped and the
lookup returns to the ready set, and when no length remains the short match
from the index, or the default, is the answer. A probe that found no clean
match but read an uncorrectable entry ends the lookup with the error kind.

``jl_rob`` takes up to three results a cycle, fills in the family's
default next hop, and releases the head slot when it is filled and the
response channel is ready. The slot's credit returns to ``jl_req`` when the
response is accepted.

Probe-work credits
~~~~~~~~~~~~~~~~~~

A lookup reserves 16 (IPv4) or 48 (IPv6) credits at acceptance. ``jl_bf``
returns ``reserved - popcount(mask)`` when it reads the lookup's mask and
``popcount(mask) - popcount(positives)`` when it releases the lookup (all
that remain when it goes to ``jl_rob``). ``jl_prb`` returns one per probe
and the lookup's remaining positive lengths when it ends. The pool,
``PROBE_POOL`` (default 512), bounds the probing queued ahead of any lookup,
which keeps a lookup positive at every length under 1,024 cycles.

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
   ``bf_req_buf_free`` pulses when a lookup enters the issue window, from
   the input buffer or straight from the input. ``jl_req`` admits a lookup
   only when it holds one of these ``BF_IN_DEPTH`` (8) buffer credits.
   ``bf_req_replay_valid`` (registered, one cycle) with ``_family`` and
   ``_prefix`` asks for a lookup's hashes again. ``jl_req`` refuses intake
   in that cycle, sends the prefix down its hash stages in the gap, and
   raises ``req_bf_replay`` with the hashes on ``req_bf_hash`` four cycles
   later, in a cycle without ``req_bf_valid``.

Probe-work credit returns
   ``bf_req_pcredit_ret`` (7 bits) and ``prb_req_pcredit_ret`` (8 bits) are
   counts returned in this cycle.

jl_bf to jl_prb
   ``bf_prb_valid`` with ``_slot``, ``_family``, ``_prefix``, ``_pos`` (bit
   ``i`` is length ``17 + i``, never zero), ``_short_valid``, ``_short_len``
   and ``_short_nh``; at most one a cycle, never refused. ``jl_prb`` holds a
   context per slot, so there is always room.

Results into jl_rob
   ``bf_rob_*``, ``prb_rob0_*`` and ``prb_rob1_*`` each carry ``valid``,
   ``slot``, ``kind`` (``JL_KIND_MATCH``, ``_DEFAULT``, ``_ERROR``),
   ``nh`` and ``len`` (7 bits). For DEFAULT and ERROR ``nh`` and ``len`` are
   don't-care and ``jl_rob`` substitutes the default. The three ports never
   name the same slot in one cycle and every slot is written exactly once
   per allocation. ``rob_prb_head`` is the oldest allocated slot (the next
   to release), used for age. ``rob_upd_pending`` has bit ``s`` set while
   slot ``s`` is allocated and its result has not been written.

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
   is invalid or shorter than ``_len``; SHORT_DEL writes (``_cover_valid``,
   ``_cover_len``, ``_cover_nh``) where it is valid with length ``_len``;
   SHORT_MOD writes ``_nh`` where it is valid with length ``_len``. MASK_SET
   and MASK_CLR set or clear mask bit ``_mask_idx`` of entry ``_top16``.
   Mask bits are never changed by a walk. An entry that reads with an
   uncorrectable error is left as it is and logged. The walk uses every
   cycle in which no lookup reads the RAM it needs. A read and the write of
   the same entry are separate RAM cycles, and a held cycle writes one
   entry and reads the next, which is in the other RAM.

jl_upd to jl_bf
   ``upd_bf_wr_req`` writes word ``_word`` of bank ``_bank`` with ``_data``
   and its parity, in a cycle the bank does not read, or ahead of the queue
   after 16 cycles of waiting. ``upd_bf_init_req`` writes every word of
   every bank to 0. ``bf_upd_perr_*`` is a valid/ready queue of words that
   read with bad parity, and the engine rewrites each reported word from
   its counter beat between commands. A word whose report cannot be queued
   is reported again the next time a lookup reads it (see "Parity").

jl_upd to jl_prb
   ``upd_prb_req`` with ``_write`` clear reads bucket ``_bucket`` of bank
   ``_bank``. At ``done`` ``prb_upd_rdata`` holds the four corrected
   entries (way ``w`` at ``[w*88 +: 88]``) and ``prb_upd_rerr`` flags the
   ways with an uncorrectable error. With ``_write`` set it writes
   ``_wdata`` with its check bits into way ``_way``. The engine uses a bank
   in a cycle when no probe uses it, or ahead of the probes after 16 cycles
   of waiting. ``upd_prb_init_req`` writes every entry empty.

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
   to three cycles, and ``bf_stat_positives`` counts a lookup's positive
   lengths when it is released.

Error records and statistics
   ``*_err_valid`` with a 64-bit ``*_err_rec`` (word 1 in bits 63:32, word 0
   in 31:0, as in interface.rst) carries at most one record per unit per
   cycle; ``*_err_drop`` pulses for a further error in the same cycle.
   ``*_stat_*`` are per-cycle event counts that ``jl_csr`` accumulates.

Filter stage
------------

The filter stage (``jl_bf``) takes one lookup a cycle from the front end
and hands it on, in arrival order, to ``jl_prb`` with its positive lengths
or to ``jl_rob`` when it has none. It is built from seven parts, one module
each.

.. list-table::
   :header-rows: 1

   * - part
     - module
     - contents
   * - pack
     - ``jl_bf_pack``, ``jl_bf_rank``
     - length ranks, slot selection, the identical-lookup check,
       probe-work return at the mask
   * - input buffer
     - ``jl_bf_buf``
     - 8 packed lookups, in order
   * - issue
     - ``jl_bf_issue``
     - the window, the spill register, bank grants, 64 staging ports, bank
       room
   * - bank (x32)
     - ``jl_bf_bank``
     - 4-entry queue, read pick and coalescing, held word, one tester, one
       answer port; the RAM beside it
   * - reassembly
     - ``jl_bf_reasm``
     - 16 entries with slot state, release, probe-work return at release
   * - parity
     - ``jl_bf_perr``
     - error log, dropped-record count, repair reports
   * - top
     - ``jl_bf``
     - replay queue and pass register, engine writes and initialisation,
       statistics, buffer and probe-work credits

Packing
~~~~~~~

A lookup arrives (cycle t, ``idx_bf_valid``) with the 48 hashes from
``jl_req`` and the mask from ``jl_idx``. The queried lengths are the mask
bits that belong to the family (the low 16 for IPv4), none when the entry
is uncorrectable. ``jl_bf_rank`` gives every queried length its rank, the
number of queried lengths above it, counted in six groups of eight and
summed over the groups above. ``jl_bf_pack`` puts the hash (53 bits: bank,
word, six bit positions) of rank j into slot j, for ranks 0 to 15. Rank r
belongs to reassembly entry r / 8 of the lookup, slot r mod 8.

The packed record is the context (slot, family, prefix, short match,
uncorrectable: 99 bits), the queried-length mask (48), the slot hashes
(16 x 53), sixteen slot-valid bits, the follower bit, the number of
reassembly entries (span, 1 to 6) and the number of queried lengths, 1,021
bits in all. It goes straight into the window when the window takes a
lookup in that cycle and the buffer is empty, and into the buffer
otherwise. ``jl_bf_pack`` also returns ``reserved - popcount(mask)``
probe-work credits one cycle later.

Sixteen slots cover every IPv4 lookup and the thirteen IPv6 lengths above
/16 of the performance tests' route mix. With eight slots, 13% of the
lookups of ``t_perf_lookup`` (reduced size) needed a further pass, which
held the rate at 0.78.

Further passes. Every queried length is tested. When the window takes a
lookup with more than sixteen queried lengths, its prefix, family, mask,
first reassembly entry and span go into a two-entry replay queue (the
window does not take such a lookup while the queue is full). The queue head
asks ``jl_req`` for the hashes of pass 2, and four cycles later the
returning hashes go through the same pack logic with ranks 16 to 23
selected into slots 0 to 7. These slots wait in the pass register, which
the window takes ahead of the buffer, and the next pass is asked for once
the window has taken it. A pass costs one refused intake cycle and about
six cycles, so a lookup with n > 16 queried lengths is released about
``6 * (ceil(n/8) - 2)`` cycles later than one with sixteen, and a run of
such lookups goes at about one lookup in that many cycles.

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
which is its leader. Followers chain: in a stream of identical lookups only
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

Issue
~~~~~

The window holds one lookup (or one further pass) with its slots and a
pending bit per slot. A slot's rank in its bank is the number of pending
slots below it that go to the same bank, plus one when the spill register
holds a slot of that bank. In each cycle a slot issues when its rank is 0
and its bank has room for one, or its rank is 1 and its bank has room for
two. Port ``p`` of bank ``b`` is driven by the spill (port 0) or the slot
of bank ``b`` and rank ``p``, an AND-OR over seventeen sources, and the
port is registered (staging, 2 x 32 ports of ``BF_WORD_AW + 36 + 7`` bits:
word, bit positions, reassembly entry and slot).

The window takes the next lookup in the same cycle when no slot is left,
or when one slot is left and the spill register is free or issues in that
cycle; the leftover slot then moves to the spill register. A lookup
therefore stays a second cycle only when two or more slots are left over.
With k queried lengths spread uniformly over 32 banks, some bank gets
three or more with probability 0.0093 (k = 5), 0.0182 (k = 6), 0.0310
(k = 7) and 0.0484 (k = 8), which would cap a one-lookup window without a
spill at 0.991 to 0.954 lookups a cycle. With the spill the window stalls
only when two slots are left over (four in one bank, two triples, or a
pair in the bank of the spill's slot), about 0.2% of lookups at k = 8 and
0.02% at k = 5. A full bank or a full reassembly holds the window. The
buffer then fills, and ``jl_req`` stops when its eight credits are gone.

The issue stage keeps a room count per bank (0 to 4), less the queries
issued and plus the entry the bank freed, which reaches it one cycle late.

Bank
~~~~

Each bank holds up to 4 queries, each in a state: waiting or read. In a
cycle in which the bank may read, the oldest waiting query (an incoming
one when none waits) gives the word, and every waiting or incoming query
for that word becomes read. The RAM is addressed straight from this pick,
so a query that finds its bank idle is read in the cycle it arrives. The
read word (65 bits with parity) is tested in the next cycle and also kept
in the bank's held-word register. Each cycle the bank answers its
lowest-numbered read query, by selecting the six bits of the word (RAM
output in the first cycle of a group, held word after) and ANDing them; a
bad parity makes the answer positive. An answer is (valid, positive,
reassembly entry, slot), registered at the bank, and its entry is freed.
The bank may read when at most one read query remains to be answered, so a
new word reaches the tester only after the previous group is done. A group
of g queries therefore takes g cycles. A bank answers one query a cycle,
which matches the one word it reads a cycle, and coalescing saves reads
and RAM power rather than answer slots.

An engine write takes the RAM in a cycle in which the bank does not read,
or at once when it has waited ``JL_HOLD_WAIT`` (16) cycles. Initialisation
writes every word of every bank and blocks reads while it runs. A write
never changes a group that has been read, because its answers come from
the held word.

Reassembly
~~~~~~~~~~

Reassembly is a ring of 16 entries in arrival order. A lookup takes one
entry per eight queried lengths (at least one), all allocated when the
window takes it, so its entries are adjacent and a further pass finds its
entry waiting. The first entry holds the context, the queried-length mask,
the follower bit, the span and the number of queried lengths. Every entry
holds a pending and a positive bit per slot, set for its slots at
allocation. The 32 answer ports set and clear these bits through a decode
of their 7-bit tag (entry, slot). The head lookup is released when none of
its entries has a pending slot, counting this cycle's answers, so a lookup
leaves in the cycle its last answer arrives. The positive bit of each
queried length is the slot bit at its rank (recomputed from the mask), or
for a follower the positive set of the lookup released before. The release
registers drive ``bf_prb_*`` or ``bf_rob_*``.

Release runs at one lookup a cycle, the arrival rate, so a delay of one
lookup (two words in one bank, a spilled slot) would otherwise stay in the
pipeline for every lookup behind it. When the head goes to ``jl_prb`` and
the next lookup has a single entry, is not a follower, has all its answers
and no positive slot, the next lookup goes to ``jl_rob`` in the same cycle.
The two ports then carry different slots, and the probe result is the
older one. A later pipeline stage returns ``popcount(mask) -
popcount(positive)`` probe-work credits for a lookup to ``jl_prb`` and
``popcount(mask)`` for one to ``jl_rob``, and counts the positives. A cycle
can return more credits than ``bf_req_pcredit_ret`` carries (127); the
excess goes out in the next cycle.

Parity
~~~~~~

A read with bad parity is one error, raised once, in the cycle the word
leaves the RAM. The answers of its group all test positive, also those
answered from the held word later, but they raise nothing more. The error
of the lowest-numbered bank is logged on ``bf_err_valid``, and the other
errors of the same cycle are counted on ``bf_err_drops`` (6 bits), which
``jl_csr`` adds into the statistic at 0x18C.

For repair, each bank has one pending report (word address). A bad read
fills it when it is empty, and a round-robin pick moves one pending report
a cycle into the 4-entry queue to ``jl_upd``. A bad read that finds its
bank's report taken by another word is not queued. The word is still bad,
and every read of it answers positive and is reported again, so it is
queued at a later read. A word that is never read again is never repaired,
and no lookup uses it. The queue itself never drops. A word can be queued
twice, and the engine then rewrites it twice from the same counters.

Latency
~~~~~~~

An unloaded lookup takes 5 cycles from ``idx_bf_valid`` to
``bf_prb_valid`` when no two of its queried words share a bank, and one
more cycle for each further query in one bank, because a bank reads one
word and answers one query a cycle. A lookup with no query reaches
``bf_rob_valid`` in 2. Further passes add about six cycles each.

.. list-table::
   :header-rows: 1

   * - cycle
     - step
   * - t
     - pack, into the window (register)
   * - t+1
     - grant and select, staging register
   * - t+2
     - bank pick, RAM read
   * - t+3
     - test, answer register
   * - t+4
     - reassembly update and release, output register
   * - t+5
     - ``bf_prb_valid``

At one lookup offered a cycle the delays above are not all drained between
lookups, so a loaded lookup spends a few cycles more in the stage than an
unloaded one. ``t_perf_lookup`` at reduced size (from ``make test``) gave a
median lookup latency of 31 cycles, against a target of 24, and a 99.9th
percentile of 36.

Full queues
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - queue
     - when full
   * - input buffer (8)
     - never overflows: ``jl_req`` admits a lookup only with a credit
   * - window (1) and spill (1)
     - the next lookup waits in the buffer
   * - bank queue (4)
     - the slot waits in the window
   * - answers (1 a bank)
     - the bank does not read until at most one answer remains
   * - reassembly (16)
     - the window does not take a lookup whose span does not fit
   * - replay queue (2)
     - the window does not take a lookup with more than sixteen lengths
   * - repair report (1 a bank, queue of 4)
     - the word is reported again at its next read
   * - error log (1 a cycle)
     - further errors of the cycle counted in ``bf_err_drops``

Cell budget
~~~~~~~~~~~

The filter stage must stay under 200,000 cells at full size (``BF_WORD_AW``
12). The budget below was set before the RTL, for eight slots and 8-entry
banks with two answers a cycle, with the input buffer share raised after
review. That design synthesized to 215,745 cells, and with eight slots
``t_perf_lookup`` ran at 0.78 lookups a cycle. Sixteen slots fixed the rate
and grew pack, buffer and issue; 4-entry banks answering one query a cycle
paid for it. The measured column is the synthesis of jl_bf alone at full
size (``tools/synth.tcl`` with ``SYNTH_TOP=jl_bf`` and the parts kept as
units, the SDC without its ``current_design`` line). The top line counts the
128 RAM macro instances of the 32 banks.

.. list-table::
   :header-rows: 1

   * - part
     - budget (cells)
     - measured (cells)
     - main cost
   * - pack
     - 17,000
     - 24,949
     - 16 slots x 53 bits, 48-way select; length ranks
   * - input buffer
     - 12,000
     - 29,905
     - 8 x 1,021 bits and the head select
   * - issue
     - 28,000
     - 39,352
     - 64 ports x 17 sources x 55 bits, staging, window, spill
   * - banks (32)
     - 90,000
     - 58,901
     - about 1,840 a bank: queue 4 x 55 bits, age order, word compare,
       held word, one tester of six 64-way selects
   * - reassembly
     - 30,000
     - 27,734
     - 32 answer ports decoded onto 16 x 8 slots, 16 x 172 bits of state,
       release ranks, the paired release
   * - parity
     - 10,000 (with top)
     - 2,637
     - parity log and reports
   * - top
     -
     - 5,447
     - replay queue and pass register, engine ports, statistics, 128 RAM
       macros
   * - total
     - 187,000
     - 188,925
     -

The same synthesis with the hierarchy flattened (``SYNTH_UNITS`` empty)
gives 179,651 cells. Its worst setup slack is -586 ps, on the path from
the ``req_bf_replay`` and hash inputs through the rank count and slot
select into the window and buffer registers, with the SDC's 500 ps input
delay on every port. In ``jl_top`` these inputs come from registers in
``jl_req`` and ``jl_idx``, but the pack path is still the stage's timing
risk. The banks meet the clock (worst slack +46 ps, RAM output to the
answer register).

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

Latency and timing as built
---------------------------

An unloaded lookup with one probe takes 16 cycles from acceptance to its
response handshake. The stages are below. Each further probe of the same
lookup adds about 8 cycles, because the lookup goes back through the
lane's age pick.

.. list-table::
   :header-rows: 1

   * - stage
     - cycles
   * - intake, slot, index read and ECC (filter hashes in parallel)
     - 4
   * - filter packing, window, bank queue, filter read and test,
       reassembly (an empty bank queue is read on arrival, and a lookup
       leaves in the cycle its last answer arrives)
     - 5
   * - probe pick, hash, bank grant, bucket read, ECC, compare
     - 5
   * - result into the head slot, response register
     - 2

The full-size synthesis (``make synth``) gives these worst slacks on ideal
clocks at the slow corner. The negative ones are fanout nets to RAM macro
pins that synthesis leaves unbuffered, and the synthesis tool's estimate
with buffering meets the clock. A layout has not confirmed this.

.. list-table::
   :header-rows: 1

   * - unit
     - worst slack (ps)
     - path
   * - ``jl_idx``
     - -1,365
     - lookup select to the write enable of 48 macros
   * - ``jl_bf``
     - -159
     - engine write data to the 32 filter banks
   * - ``jl_csr``
     - +21
     -
   * - ``jl_upd``
     - +74
     -
   * - ``jl_prb``
     - +149
     -
   * - ``jl_rob``
     - +348
     -
   * - ``jl_req``
     - +365
     -

Resets and errors
-----------------

There is one clock and one active-low reset, asserted asynchronously and
released through ``jl_rst_sync``. Reset clears all control state but not
the RAMs. SECDED corrects single-bit errors on every read and flags double
errors. A bad filter parity makes the query positive, is logged, and the
word is rewritten from its counters between commands.
