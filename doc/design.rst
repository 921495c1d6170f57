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
``PROBE_POOL`` (default 512, and never above 512 because a larger write
stores 512), bounds the probing queued ahead of any lookup, which keeps a
lookup positive at every length under 1,024 cycles. A larger pool would let
more IPv6 lookups positive at all 48 lengths queue ahead, and the bound
would no longer hold.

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
   read with bad parity; ``jl_bf`` drops a report when its queue of 4 is
   full, and the engine rewrites each reported word from its counter beat
   between commands (see Index repair for the order of jobs).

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

An unloaded lookup with one probe takes 18 cycles from acceptance to its
response handshake. The stages are below. Each further probe of the same
lookup adds about 8 cycles, because the lookup goes back through the
lane's age pick.

.. list-table::
   :header-rows: 1

   * - stage
     - cycles
   * - intake, slot, index read and ECC (filter hashes in parallel)
     - 4
   * - filter ranks, window, bank queue, filter read and test,
       reassembly (an empty bank queue is read on arrival, and a lookup
       leaves in the cycle its last answer arrives)
     - 7
   * - probe pick, hash, bank grant, bucket read, ECC, compare
     - 5
   * - result into the head slot, response register
     - 2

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
fewer gates each than a binary select. The write data still comes in the
cycle of the write, from the lane's queue, and drives one macro per row and
bit.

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
     - lookup select to the write enable of 48 macros (before the
       registered RAM requests above)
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
word is rewritten from its counters between commands. An uncorrectable index entry is
rebuilt from the length counts and the hash table between commands (Index
repair).
