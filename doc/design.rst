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
       held intake cycles for the engine
   * - ``jl_idx``
     - the four index RAMs (IPv4 and IPv6, even and odd /16), SECDED
       correction, and the engine's walk port
   * - ``jl_bf``
     - query expansion, 32 filter banks with per-bank queues, reassembly of
       each lookup's positive lengths in order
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

``jl_bf`` turns each lookup into one query per set mask bit. Each query's
rank among the same-bank queries of its lookup is computed in the buffer
stages, so the expander, which works on the two oldest lookups, only adds
small ranks. Every bank queue takes up to two queries a cycle. Each bank
reads one word a cycle, and the read answers every query waiting in that
bank's queue for the same word, so a stream of identical lookups whose
lengths share a bank still runs at one lookup a cycle. A query is positive
when all six of its bits are set or the word's parity is bad. The
reassembly window holds at least 16 lookups in arrival order with a pending
and a positive bit per length, and releases the oldest one per cycle once
its last query has returned. A lookup with no positive length, or with an
uncorrectable index entry, goes straight to ``jl_rob``.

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
positive length, which were prepared while the probe was in flight, and
when no length remains the short match from the index, or the default, is
the answer. A probe that found no clean match but read an uncorrectable
entry ends the lookup with the error kind. The section "Probe loop" below
gives the stages cycle by cycle.

``jl_rob`` takes up to three results a cycle, fills in the family's
default next hop, and releases the head slot when it is filled and the
response channel is ready. A result for the head slot goes to the output
register in the cycle it arrives, so ``m_rsp_tvalid`` rises the next cycle,
whether the result came from ``jl_bf`` or from a probe lane. The slot's
credit returns to ``jl_req`` when the response is accepted.

Probe-work credits
~~~~~~~~~~~~~~~~~~

A lookup reserves 16 (IPv4) or 48 (IPv6) credits at acceptance. ``jl_bf``
returns ``reserved - popcount(mask)`` when it reads the lookup's mask and
``popcount(mask) - popcount(positives)`` when it releases the lookup (all
that remain when it goes to ``jl_rob``). ``jl_prb`` returns one per probe
and the lookup's remaining positive lengths when it ends. The pool,
``PROBE_POOL`` (default 512), bounds the probing queued ahead of any lookup,
which keeps a lookup positive at every length under 1,024 cycles.

Probe loop
----------

Each lane is a loop of stages around its bank request. A lookup enters the
loop either straight from ``jl_bf`` (when the lane has nothing waiting for
the pick) or through the age pick, probes its longest remaining positive length, and on a miss goes
round again with the next length without passing the pick. Cycle numbers
below count from the cycle in which ``bf_prb_valid`` is high.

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
written when the lookup arrives and again only when the lookup returns to
the ready set. While a lookup goes round the loop its state travels with
its probe, so the context of a lookup in flight is stale and nothing reads
it.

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
     - on arrival, and on return (the lengths not yet probed)
   * - ``top``
     - 6
     - the cycle after arrival, and on return (index of the longest length
       in ``pos``)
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
none is loaded over a lookup that stays:

- P2 moves on only when the key register can take its slot.
- The key register moves on only when the spare is empty. Its key then goes
  to the request register if that is free (and no retry takes it), and to
  the spare otherwise. It can take a new key when it is empty or hands its
  key on in that cycle.
- The spare goes only into the request register, ahead of the key register.

When the request register stays busy, the spare fills, then the key
register and P2 hold and the pick does not fire (level two fires only when
P2 can move). No lookup is dropped. The bypass loads the key register with
an arriving lookup only in a cycle in which P2 is empty, level one holds no
winner (so nothing fires), and the key register is empty or hands its key on.
Otherwise the arrival waits in the ready set, which is always possible
because every slot has its context.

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

The request register is held until both banks are granted. It is loaded,
when it is empty or granted in that cycle, from one of three sources in
this order:

#. a retry from the decision stage (a miss with lengths left),
#. the spare register, which takes a hashed key when the request register
   was busy,
#. the hash stage.

A retry that finds the request register held by another lookup's ungranted
request is not kept waiting. Its lookup returns to the ready set: the
context gets ``rem`` with the next length still in it and ``top`` pointing
at that length, and ``inflight`` is cleared. The context is written for
every miss with lengths left, whether the retry gets in or not, so only the
``inflight`` bit waits for the lane's grant and the grant does not reach
the context's write enables. The lookup then comes back
through the pick, key and hash stages and reaches the request register
four cycles later than a retry would.
This happens only under bank contention.

Retries go ahead of new lookups into the request register. This cannot
starve the oldest lookup. The loop (request, read and decision stages)
holds at most three lookups, each with at most 47 lengths left, and while
the oldest lookup of the lane is ready no younger one enters the loop: the
pick takes the oldest ready slot, and the bypass is used only when no slot
of the lane is ready. Once the lookups in the loop end or return, the
oldest one gets the request register. The probe-work pool still bounds the
probes queued ahead of a lookup, so the 1,024-cycle bound stands.

Bank grant
~~~~~~~~~~

``jl_prb_arb`` is unchanged. A probe gets both of its banks or neither.
The older of the two lane requests goes first, by an age order that is
registered a cycle ahead from the slots that will be in the request
registers (the retry source included), and the younger takes its banks when
they do not overlap. The engine takes a bank that neither lane asks for, or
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
clean or not. An ECC fall-back therefore delays at most one other result of
the lane by one cycle, and only while the lane produces results back to
back.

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
     - ``bf_prb_valid``; prefix OR over ``pos`` (6 levels), one-hot of the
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
prepared next length at the end of cycle 4, so the second probe is granted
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
- Q is unchanged from the previous design apart from the retry source of
  the age order, which adds two levels ahead of a register. The next-key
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
  lane's grant (the request register must be free), about 13 levels to the
  request mux. The fall-back decode (syndrome, flip, compare) is about 20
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
   ``req_bf_valid``, ``_slot``, ``_family``, ``_prefix`` (key form) and
   ``_hash`` (48 x 53 bits, length ``17 + i`` at ``[i*53 +: 53]``; for IPv4
   only ``i < 16`` are meaningful) arrive in the same cycle as
   ``idx_bf_valid`` and the index result: ``_short_valid``, ``_short_len``,
   ``_short_nh``, ``_mask`` (48 bits, upper 32 zero for IPv4) and
   ``_uncorrectable``. ``bf_req_buf_free`` pulses when ``jl_bf`` takes a
   lookup out of its input buffer; ``jl_req`` admits a lookup only when it
   holds one of these ``BF_IN_DEPTH`` (8) buffer credits.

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
   per allocation. ``prb_rob0_*`` and ``prb_rob1_*`` are not registered at
   the sender: they come from the decision stage of the probe loop through
   a few gates, so that a hit reaches the output register in its decision
   cycle. ``rob_prb_head`` is the oldest allocated slot (the next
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
   read with bad parity; ``jl_bf`` drops a report when its queue of 4 is
   full, and the engine rewrites each reported word from its counter beat
   between commands.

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

An unloaded lookup with one probe takes 14 cycles from acceptance to
``m_rsp_tvalid``, with the stages below, and each further probe of the same
lookup adds 3 cycles. The probe and release rows are checked cycle by cycle
by the unit testbenches ``dv/unit/prb`` and ``dv/unit/rob`` (``make test``);
the total is their sum with the front end and a filter stage of 5 cycles.
With the filter stage of 7 cycles an unloaded one-probe lookup took 16
cycles in a top-level run of ``t_smoke`` (seed 2), measured once by a
latency monitor that is not part of the testbench, so no make target
repeats it. A lookup with no positive length spends one cycle in ``jl_rob``
after ``bf_rob_valid``, and took 9 cycles in the same run. It leaves ``jl_bf`` before the point
at which a lookup with positive lengths reaches ``jl_prb``.

.. list-table::
   :header-rows: 1

   * - stage
     - cycles
   * - intake, slot, index read and ECC (filter hashes in parallel)
     - 4
   * - filter ranks, window, bank queue, filter read and test,
       reassembly
     - 5
   * - probe: key, hash, bank grant, read with raw compare and syndromes
       (cycle 0 to 3 of "Timing of one probe")
     - 4
   * - decision into ``jl_rob`` and the output register
     - 1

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
     - -76
     - key-register take to the pick's accept and the ``inflight`` bits,
       through nets of 90 to 126 loads (alone, with its ports at the
       constraint file's delays; with buffering the estimate meets the clock
       with 45 ps to spare)
   * - ``jl_rob``
     - +348
     -
   * - ``jl_req``
     - +365
     -

The ``jl_prb`` row comes from a synthesis of ``jl_prb`` alone with the
synthesis script (``tools/``), the same libraries and the constraint file
without its ``current_design`` line, so its ports carry the file's 500 ps
input and output delays. ``make synth`` has not been rerun with the new
probe loop, and the other rows are from before it.

Resets and errors
-----------------

There is one clock and one active-low reset, asserted asynchronously and
released through ``jl_rst_sync``. Reset clears all control state but not
the RAMs. SECDED corrects single-bit errors on every read and flags double
errors. A bad filter parity makes the query positive, is logged, and the
word is rewritten from its counters between commands.
