Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and saw only the requirements and the plan. A second reading of the plan
added cases D1 to D4. Each row gives the failing case, its severity, the fix
that is now in design.rst and interface.rst, and the test or run that covers
it. Test names refer to dv/tests/testlist*.txt and dv/unit/.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - The table holds 10.1.0.0/20 and other /24s under 10.1/16. Insert
       10.1.2.0/24, then delete the /20. A lookup of 10.1.2.3 tests /24
       before the insert's filter write and probes /20 after the delete, so
       it answers the short match, which no table state ever gave.
     - high
     - The engine fences between commands. Before a command's first on-chip
       write it waits until every lookup accepted before the previous
       command's last on-chip write has its result in the reorder buffer.
     - t_cross_cmd
   * - R2
     - IPv4-only traffic at one lookup a cycle during a /0 walk. A
       single-port index RAM needs a read and a write cycle per entry, so
       intake loses 2 in 16 (0.875).
     - high
     - Each family's index is two RAMs (even and odd /16). A walk uses every
       cycle in which no lookup reads its RAM, and a held cycle writes one
       entry and reads the next, which is in the other RAM.
     - t_zero_route, t_walk_rate, dv/unit/idx
   * - R3
     - 128 IPv6 lookups positive at all 48 lengths arrive back to back.
       6,144 probes at two a cycle or fewer finish after about 3,000 cycles
       and the 1,024-cycle bound fails.
     - high
     - Probe-work credits. A lookup reserves 16 or 48 at acceptance and
       returns them as its mask, its positives and its probes become known.
       Intake waits for credits.
     - t_eq4_bound, the bound assertion in jl_top_chk
   * - R4
     - 524,288 entries is exactly 512K, and a two-choice four-way table
       cannot fill past about 97%, so loading 512K routes ends in TABLE_FULL
       statuses.
     - high
     - No change to the geometry. The specification states the capacity as
       524,288 entries with inserts expected to succeed to 90% load, and the
       README gives the measured load at the first failure.
     - t_insert_fail
   * - R5
     - The first /24 under a /16 is inserted. The filter counter write
       succeeds, the filter word and hash entry are written, then the
       length-count write returns SLVERR and the mask bit is never set. The
       route is unreachable.
     - high
     - Every counter write of an insert is acknowledged before the first
       on-chip write, so an error leaves the table unchanged. See also D1.
     - t_cnt_error
   * - R6
     - A soft error clears one of a /24's six bits in its filter word. Every
       lookup under it tests negative and returns the covering route with no
       flag.
     - high
     - Filter words carry even parity. Bad parity makes the query positive,
       is logged, and the engine rewrites the word from its counters between
       commands.
     - t_parity
   * - R7
     - First /24 under a /16. With the hash entry written before the mask
       bit, an installed route lacks its mask bit for a few cycles.
     - medium
     - Insert writes the filter word, the mask bit, then the hash entry.
       Delete invalidates the entry first.
     - t_invariants, dv/unit/upd
   * - R8
     - The 1.02 probe target allows about 4.9 candidate lengths longer than
       the match at a false-positive rate of 0.0041. A uniform IPv6 length
       histogram gives about 7.4.
     - medium
     - The verification plan names the length histogram used for the
       targets, and the measured mean candidate count is printed beside the
       equation (3) prediction. Routes of 16 bits or less take no filter
       bits.
     - t_perf_lookup
   * - R9
     - Picking the two oldest ready lookups of 128 in one cycle, and issuing
       two of 96 window queries per filter bank in one cycle, each take
       about 2.5 ns against 1.667 ns.
     - medium
     - The probe lanes split by slot parity with a two-level registered age
       pick. The filter expander takes same-bank ranks computed in earlier
       stages.
     - make synth: jl_prb meets the clock with +149 ps; jl_bf's worst path
       is the engine's write-data fanout, not the expander
   * - D1
     - A counter write error on an insert leaves the length count at 1. The
       retried insert takes it to 2, so with the mask bit written only on a
       0 to 1 change the route is installed without its mask bit. A delete
       whose length-count write fails after its filter counters reached 0
       leaves an installed route whose filter word is later rebuilt without
       its bits.
     - high
     - The mask bit is set on every long insert, whatever the count. A long
       delete invalidates the hash entry before writing its counters, and
       skips the mask clear and filter rewrite if a counter write fails, so
       a failure can only leave counts too high.
     - t_cnt_error
   * - D2
     - A single kick path of 32 moves meets a full bucket at each step with
       probability about 0.85 near 90% load, so the first insert failure is
       expected near 85% load.
     - high
     - The engine searches breadth first from both candidate buckets, up to
       three moves deep (170 buckets), and executes the chain found from its
       free end backwards. KICK_LIMIT now bounds the depth (default and
       maximum 3).
     - t_insert_fail, t_kick_bound
   * - D3
     - A burst of lookups to one address whose /16 has lengths sharing a
       filter bank needs two reads of that bank per lookup, so intake falls
       to half rate.
     - medium
     - One bank read answers every query waiting in that bank's queue for
       the same word.
     - dv/unit/bf (identical-lookup throughput)
   * - D4
     - A double-bit error in one way of a bucket makes every command that
       reads the bucket abort with ECC_ERROR, so healthy routes in it can
       never be deleted or modified, and nothing clears the bad entry.
     - high
     - Delete and modify act on a clean match beside a bad entry. A clear
       entry command empties an entry that reads uncorrectable. An
       uncorrectable index entry is rebuilt by the engine between commands
       (design.rst, Index repair).
     - t_ecc_double, t_idx_repair

Review of the filter stage, probe loop and index repair
-------------------------------------------------------

The reworked filter stage, the shorter probe loop and the repair of
uncorrectable index entries were reviewed before their RTL by a reviewer who
had no part in them and saw only the requirements and the design. Rows R10
and R11 are the faults of the earlier plan that led to the rework.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R10
     - The filter stage of the first landing stored 48 hashes per buffered
       lookup and chose each of 64 bank ports from 48 candidates of two
       lookups, and its answer path decoded 256 sources into the window. It
       was 881,538 of the block's 1,189,919 cells.
     - high
     - The filter input packs the hashes of the queried lengths into
       sixteen slots, each bank answers from a held word at a bounded rate,
       and each part has a cell budget (design.rst, Filter stage).
     - ``make synth``, synthesis of jl_bf alone
   * - R11
     - A stream of identical lookups whose /16 has three lengths in one
       filter bank needs three answers of that bank per lookup and runs at
       2/3 lookup per cycle.
     - high
     - A lookup identical to the one before it borrows its filter answers,
       unless an engine write request was up between the two acceptances.
     - dv/unit/bf, t_follower
   * - E1
     - The probe lane's two-level pick registers slot 4 as a group winner in
       two consecutive cycles, because the slot is marked in flight only
       after the second level, so one lookup runs two probe sequences and
       writes its reorder slot twice.
     - high
     - The pick masks every slot held anywhere in the lane's pipe, and the
       second level checks its winners against the current in-flight bits.
     - dv/unit/prb, formal/jl_prb
   * - E2
     - A retry takes the free request register while the spare holds one
       lookup and the hash stage another, which then has nowhere to go. A
       lookup arriving while a picked one is in the key stage bypasses into
       the same key register.
     - high
     - The pick runs against a credit of free places in the pipe, and the
       bypass is taken only when the pipe is empty.
     - dv/unit/prb, formal/jl_prb
   * - E3
     - Lengths past the eighth were to count as positive without a query.
       In an IPv6 /16 with thirteen lengths, a lookup answered by the /20
       then probes five unqueried lengths, and a fraction of 0.5% such
       lookups exceeds 1.02 probes per matching lookup.
     - high
     - Every queried length is tested. Sixteen slots are packed on arrival,
       and a lookup with more lengths takes further passes of eight, with
       its hashes formed again by ``jl_req``.
     - t_perf_lookup, dv/unit/bf
   * - E4
     - With one lookup in the window, three slots in one bank hold the
       window a second cycle. For eight lengths at random over 32 banks that
       happens to 4.8% of lookups, so random traffic falls below 0.99.
     - high
     - A one-slot spill register takes the leftover slot, and its rank is
       counted in the next lookup's issue, so the window moves on unless
       two slots are left over (about 0.2% of lookups with eight lengths).
     - t_perf_lookup
   * - E5
     - A filter word with a stuck bit is read by a hot flow every cycle.
       Parity reports go ahead of commands in the engine, the queue refills
       during each rewrite, and no command ever starts.
     - high
     - Between two accepted commands the engine runs at most one background
       job (parity rewrite or index repair) while a command waits.
     - dv/unit/upd
   * - E6
     - Two queried words of one lookup in one bank are read in consecutive
       cycles, so the filter stage takes 6 cycles and the one-probe lookup
       15, for about 62% of lookups with eight lengths.
     - medium
     - The latency is stated as 5 cycles plus one per further word in one
       bank. The median and 99.9th percentile are measured at full load.
     - t_latency, t_perf_lookup
   * - E7
     - Followers borrow only filter answers, so an identical stream whose
       lookups need two probes with overlapping bank pairs runs at no more
       than 0.5 lookups a cycle.
     - medium
     - None. Such a stream needs a filter false positive (about 0.4% per
       queried length) on the one address. It is listed in the README's
       known issues.
     - none
   * - E8
     - The repair's write step could be read as writing back the
       uncorrectable word that its read returned, so the repair would repeat
       forever.
     - low
     - The write ignores the read data and writes the rebuilt short part and
       mask with fresh check bits.
     - dv/unit/upd
   * - E9
     - A group of six queries on a word with bad parity is answered over
       three cycles, and each answering cycle could raise its own parity
       error and report.
     - low
     - The error, its record and its repair report are raised once per read.
     - dv/unit/bf
   * - E10
     - The input buffer's share of the cell budget ignores the load select
       of each flop and the head select.
     - low
     - Budget lines corrected, and the synthesized count per part is given
       in design.rst.
     - synthesis of jl_bf alone

Review of the filter intake for many lengths
--------------------------------------------

A budget check of the filter intake against a route table shaped like a
public one, with a cycle model that assumes route counts per /16 that fall
with rank, gave rows R12 to R15 before the intake was redesigned. The new
intake (one query stream over 32 lanes, query and entry credits) was then
written into design.rst and read by a reviewer who had no part in it and saw
only the requirements and that design.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R12
     - On a public-shaped table a lookup queries 10 to 20 lengths on
       average, with two peaks (IPv4 about 6 to 11, IPv6 about 20 to 40).
       Sixteen issue slots a cycle give at most 16 over that mean, 0.82 on
       the densest spread, and a cycle model gives 0.70 to 0.78. A first
       budget of "a stream averaging 12 at 0.99" did not describe that
       table.
     - high
     - The rate budget is set on the new table's own measured distribution
       of queried lengths, and the intake has 32 slots as one stream over
       32 lanes.
     - dv/unit/bf (stream drawn from the measured distribution);
       t_perf_lookup on the public-shaped table (make perf)
   * - R13
     - The 16-entry reassembly ring holds one entry per eight lengths from
       window to release, at least 5 cycles and about 9 for 48 queries over
       32 banks. Two 48-length or four 32-length lookups fill it, so by
       Little's law runs of long lookups are capped at 0.22 to 0.45 lookups
       a cycle whatever the slot count.
     - critical
     - The ring has 64 entries, sized by Little's law in design.rst
       ("Sizing"), and is counted in the cell shares.
     - dv/unit/bf runs of 32- and 48-length lookups
   * - R14
     - A bank queue uses three entries and takes two queries a cycle. With
       32 queries spread over 32 banks about 2.6 banks a cycle get three or
       more, so 32 slots in lookup-sized windows give about 22 reads a
       cycle: 0.68 lookups a cycle at 32 lengths. Four ports and 8-entry
       queues would exceed a 250,000-cell cap.
     - high
     - A query that finds its bank full waits only in its own lane, so two
       ports a bank carry about 29 queries a cycle. Queues have six entries.
       The cap is 350,000 cells with per-part shares set before the RTL.
     - dv/unit/bf rates; make synth per-part cell counts
   * - R15
     - The measured probe figure counts lookups matched from the index,
       which need no probe, while the printed prediction is for lookups
       matched above /16, so the two do not compare. On the new table
       equation (3) with the measured false-positive rate of 0.0032 per
       query gives 1.01 to 1.03 overall and 1.04 to 1.05 for IPv6 alone.
     - medium
     - The prediction is printed for the same quantity as the measurement,
       over the measured mix of short and long matches, and per family for
       lookups matched above /16. The figure is reported as measured.
     - t_perf_lookup on both tables
   * - S1
     - The query credits of an IPv6 lookup stay reserved until its surplus is
       counted. With the surplus taken from a register after the pack
       register and another in ``jl_req``, the hold is 7 cycles, and a stream
       of IPv6 lookups with 5 lengths is admitted at 6 in 7 cycles (0.857)
       with 320 credits. On a 70/30 mix a model of the stated loop gave 0.978
       to 0.988.
     - high
     - The surplus is counted in the arrival cycle and registered once in
       ``jl_bf``, ``jl_req`` compares its pool registers directly (a hold
       of six cycles), lane credits return three cycles after the pop, and
       the lanes have sixteen rows (512 credits). The sizing table was rerun
       with these delays on the public-shaped distribution.
     - dv/unit/bf rates; t_perf_lookup on both tables
   * - S2
     - With the positive-length stage after release, a lookup to ``jl_prb``
       and a younger one to ``jl_rob`` can return their probe-work credits in
       the same later cycle together with an arrival's surplus, 143 in all,
       past the 127 that ``bf_req_pcredit_ret`` carries, and credits are lost.
     - high
     - Both release returns are taken in the release register cycle, and the
       excess over 127 waits in a carry register wide enough for the whole
       pool. The checker asserts that the pool never exceeds its size.
     - checker in every top-level test; dv/unit/bf credit balance
   * - S3
     - The design called a follower's queried lengths empty. The next lookup
       of a stream then sees an empty previous mask and queries again, so
       only every second lookup follows, and the probe-work return at
       release (mask less positives) goes negative.
     - high
     - A follower keeps its queried lengths in its record and in the
       previous-lookup register and uses them for its probe-work credits; it
       only issues no query (``k`` of 0 in the stream).
     - dv/unit/bf identical streams; checker credit pool assertion
   * - S4
     - Initialisation blocks filter reads for at least 4,096 cycles, and a
       lookup in flight could then miss its 1,024-cycle bound or combine
       the table before and after initialisation.
     - medium
     - None needed: the interface specification already holds intake and
       waits for every accepted lookup before initialisation writes.
     - t_reset, t_random_init
   * - S5
     - A release of one lookup a cycle turns every cycle in which the head
       waits into backlog that only intake gaps drain. A model gave a
       median of 24 to 25 cycles for the whole block, with no margin.
     - medium
     - Release of up to two lookups a cycle to the probe lanes' own ports
       and ``jl_rob``; the model median from acceptance to release fell from
       23 to 13 cycles.
     - t_perf_lookup median on both tables
   * - S6
     - The issue and pack shares were smaller than the selects they list (64
       ports x 32 sources x 57 bits needs about 62,000 cells).
     - medium
     - Bank ports serve fixed halves of the lanes (16 sources a port), and
       the shares were set again. The measured counts are given beside them.
     - make synth per-part cell counts
   * - S7
     - No reset value was stated for the follower state. A quiet flag that
       leaves reset set, with an unreset previous prefix, can make the first
       lookup after a reset a follower of a lost lookup.
     - medium
     - The quiet flag and the previous queried mask reset to zero, so the
       first lookup after a reset never follows.
     - dv/unit/bf reset in mid-run; t_reset_meet
   * - S8
     - The claim that a bank queue never holds more than ``BF_QDEPTH - 1``
       fails when a forced engine write takes a read cycle of a saturated
       bank.
     - low
     - The checker asserts at most ``BF_QDEPTH``.
     - checker in every test

The revised design (release of two lookups a cycle, bank ports by lane
parity, sixteen slots an entry, the stated credit timing) was read again by
another reviewer under the same rules.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - G1
     - Two lookups with no positive length cannot leave in one cycle,
       because ``jl_rob`` has one port for the filter stage. A stream of
       such lookups (random IPv4 addresses under /16s of /24 routes, outside
       every one of them) is released at one a cycle, and by the model's
       one-release row its median would be about 25 cycles.
     - high
     - ``jl_rob`` takes two ports from the filter stage, split by slot
       parity like the probe ports, so a pair leaves whatever its positive
       lengths.
     - dv/unit/rob; dv/unit/bf; t_perf_lookup
   * - G2
     - The ring had no valid bit and positive bits were never cleared: right
       after reset an empty entry behind the head looks complete and could
       be paired, and after a wrap a lookup could inherit an old positive
       bit.
     - medium
     - Each lookup's first entry has a valid bit, set at allocation and
       cleared at release, required for the head and the pair, and
       allocation clears the positive bits of every entry it takes.
     - dv/unit/bf; checker of jl_bf
   * - G3
     - The cell shares are smaller than the per-bit costs stated beside
       them (lanes 112,896 at 3.5 cells a bit, bank queues 90,624 at 8),
       which puts the stage near 375,000 cells.
     - medium
     - The measured counts of each part are given beside the shares, and a
       miss of the cap is listed.
     - make synth, per-part cell counts
   * - G4
     - Initialisation with lookups in flight blocks filter reads for 4,096
       cycles or more.
     - medium
     - None needed: interface.rst holds intake and waits for every accepted
       lookup before initialisation writes.
     - t_reset, t_random_init
   * - G5
     - The positive-length stage recomputes 48 ranks and selects by them in
       one cycle, which a first synthesis missed by 16 ps with 150 ps port
       delays.
     - low
     - The record keeps the six group counts of its queried mask, so the
       stage adds one count within a group of eight to a stored sum.
     - make synth; layout of jl_bf
   * - G6
     - "Latency and timing as built" still gave the previous design's 14
       cycles for one probe.
     - low
     - The section gives the new figures as measured by t_latency.
     - t_latency
   * - G7
     - Sizing figures did not match the parity ports (6.8 heads turned away,
       not 3.3), and the reservation hold was given as both six and seven
       cycles.
     - low
     - Corrected in design.rst.
     - none

Port budgets between units
--------------------------

The first rule for the port budgets of the unit layouts had the faults of
row R16. The rule that replaced it is in design.rst, "Port budgets".

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R16
     - The first rule asked that the sender's output delay and the
       receiver's input delay add up to at least the period less a wire
       allowance, which has the wrong sign. X = 783 and Y = 784 meet it,
       each unit passes with 884 and 883 ps of logic, and the joined path
       takes 1,867 ps. The rule also said nothing of hold, and could leave
       a path straight through a unit a negative budget.
     - high
     - X + Y must be at least the period plus the wire and skew
       allowances. The minimum delays for hold are no larger than the
       sender's shortest path gives, less the skew. The ports at the ends
       of a path through a unit have pairs of their own.
     - ``make pnr`` of every unit with the new constraints, and the slack
       of the paths between units in the full-size ``make synth``

Review of the filter stage closure
----------------------------------

Rows R17 to R19 come from the review of the plan to return probe-work
credits at the filter stage's release, which was dropped for the scheme
below. The revision that followed (a query's credit returned when its
answer is negative, reassembly by counts with four positive ports, lane
halves, issue room from registers, engine write copies) was written into
design.rst and read by a reviewer who had no part in it and saw only the
requirements and that design (rows V1 to V13). The choice of the filter
bank from the family, the /16 and the length, and the revised bound of the
probe-work pool, were then read by a second reviewer under the same rules,
who also saw interface.rst (rows W1 to W9).

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R17
     - With credits taken at release, a stream of one address positive at
       all 48 IPv6 lengths gives a leader and about 61 followers of one
       ring entry each, each released only after 48 credits return, and
       the last finishes after about 1,590 cycles. No pool size fixes it.
     - high
     - Credits stay taken at intake and cover every admitted lookup,
       followers included. The surplus returns two cycles after arrival,
       a negative answer returns its credit when it arrives, and a follower
       holds its leader's queried count until its release.
     - t_eq4_bound 45 (``make test``, 785 cycles at worst); t_eq4_bound
       205 (``make perf``)
   * - R18
     - A credit count of the head's positives added to the release cycle
       lands on reassembly paths that already miss the clock.
     - medium
     - The count of a cycle's negative answers is registered before it is
       added to ``bf_req_pcredit_ret``, and nothing is counted at release
       but a follower's return.
     - dv/unit/bf (returns checked cycle by cycle); ``make synth``
   * - R19
     - The run at 0.9285 refused 7.15% of cycles, 5% of them for
       probe-work credits. The rest, at LKP_LIMIT, stays, so the credit
       change alone cannot reach 0.99 on the public-shaped table.
     - medium
     - A cycle model of the lookup path, calibrated on that run, gave
       0.9335 with the new credits at LKP_LIMIT 24, and no limit that
       keeps the median at 24 reaches 0.99. With a lookup's queries in
       distinct banks it gave 0.9955. The filter bank is now chosen from
       the family, the /16 and the length ("Bank choice"), and LKP_LIMIT
       stays at 24.
     - t_perf_lookup 207 and t_perf_update 208 (``make perf``), refusals
       printed by cause
   * - V1
     - A positive answer taken by an idle port in the cycle that completes
       its lookup: the count reaches zero in that cycle, but the stored
       positive bits do not hold it yet, so the lookup leaves without that
       length, answers with a shorter route, and one credit is lost.
     - critical
     - The positive bits selected for release include the writes of the
       cycle's four positive ports.
     - dv/unit/bf (last positive answer taken at once, with a follower
       behind)
   * - V2
     - A lookup with no query bypasses an empty ring and takes an entry,
       but the head entry pointer stays behind, so the next lookup is
       judged on the wrong entries and leaves early with shifted ranks.
     - critical
     - A bypassed lookup advances the head pointer by its entry, as the
       allocation does.
     - dv/unit/bf (a 20-query lookup behind a bypassed one)
   * - V3
     - "Probe-work credits" under "Lookup path" still gave the return at
       release beside the new return of negative answers, so a reader
       would return the same credits twice.
     - high
     - The section was rewritten to the new rule, with one place for the
       cycles ("Credits" of the filter stage).
     - dv/unit/bf; the checker's cycle-by-cycle return check
   * - V4
     - Initialisation still drove the write data pins of every filter RAM
       through one multiplexer, the path that missed the clock.
     - high
     - Initialisation writes go through the registered write copies, so
       the RAM pins see registers only.
     - t_reset; synthesis of jl_bf alone (+486 ps on that path)
   * - V5
     - An engine write request still up in the cycle after done was loaded
       again, and a second write could be done while no request was up.
     - medium
     - No write is taken in the cycle after done, asserted in the checker.
     - dv/unit/bf (request held one cycle after done)
   * - V6
     - "Even and odd lookups" of the record stores could be read as slot
       parity, which a bypassed lookup breaks.
     - medium
     - The stores take lookups alternately in the order they are stored,
       and the head's slot is kept in a register.
     - dv/unit/bf; checker of jl_bf
   * - V7
     - Positive ports do not take answers by age, so younger answers can
       delay an older lookup by more than the bound counts.
     - medium
     - Not fixed. Listed among the gaps of the bound in design.rst and in
       the known issues.
     - t_eq4_bound 45 and 205 measure the bound
   * - V8
     - The completion path (positive pick, count per entry, zero test,
       selects by the head pointer, next head pointer) is about 35 logic
       levels.
     - medium
     - Ports picked from the first and last positive answer in a turning
       order, which shortened the pick. The rest stands; the measured
       slack is in the README.
     - ``make synth``
   * - V9
     - The cell table did not close at 350,000 with the stated shares.
     - medium
     - The measured counts are given. The stage is over its cap, listed
       in the known issues.
     - ``make synth``
   * - V10
     - PROBE_POOL writes below 48 or below the credits out were
       undefined.
     - medium
     - Values below 48 act as 48, the headroom is signed, and a write at
       any time is specified in interface.rst.
     - t_probe_pool 38 and 43
   * - V11
     - "A reset clears every pool" reads as no free credits.
     - low
     - Reset leaves every pool full, as the text now says.
     - t_reset_meet 44 (a lookup in the first cycle after reset)
   * - V12
     - The follower return at release needs a popcount of the leader's
       positives and the sum in one cycle.
     - low
     - Not changed; the slack of the path is measured by synthesis.
     - ``make synth``
   * - V13
     - The cell table's total did not match its parts.
     - low
     - The table gives the new measured counts.
     - none
   * - W1
     - "Reassembly" still returned credits at release for every lookup
       beside the negative-answer returns, which returns some twice, and
       gave 144 as the most a cycle.
     - high
     - Only a follower returns credits at release. Up to 176 can fall due
       in one cycle, and the excess waits in the carry.
     - dv/unit/bf (returns checked every cycle and per lookup)
   * - W2
     - With the bank choice, 127 older lookups of X's /16 that query two
       of X's lengths keep 254 queries in X's banks while holding only
       254 credits, which the bound's filter term does not count.
     - medium
     - Not fixed. The bound section lists it, with the pool that a serial
       sum would allow, and the known issues list the gap.
     - t_eq4_bound 45 and 205
   * - W3
     - The issue stage orders lane heads by lane from the oldest lane, not
       by age, so a younger query can pass an older one at its bank.
     - medium
     - Not fixed; listed with the gaps of the bound.
     - t_eq4_bound 45 and 205
   * - W4
     - A full table with one IPv4 /16 holding all 65,536 /32s puts about
       80,000 routes into one bank, which about half of all lookups query,
       estimated at up to 1.11 probes per matching lookup.
     - high
     - The bank bits of prefix bits 16 to 20 stay programmable, so one
       /16 and length spreads over 32 banks for lengths of 21 or more.
     - estimate in design.rst ("Sizing"); t_perf_lookup 207 on the
       public-shaped table; no dense-/16 table has been run
   * - W5
     - A stream of one /16 with mask {32, 64} put both queries in one bank
       (lengths 32 and 64 share their low five bits), 0.5 lookups a cycle.
     - medium
     - Length bits 5 and 6 give bank bits 16 and 5, so 32, 40, 44, 48, 56
       and 64 go to different banks; the pairs that share a bank are
       listed in "Bank choice".
     - t_perf_lookup 207 (``make perf``)
   * - W6
     - The engine's forced bank takes and the fall-back cycle of corrected
       entries are short in the bound.
     - low
     - Listed with the gaps of the bound.
     - none
   * - W7
     - A seed commit with lookups still in flight changes their hash.
     - low
     - interface.rst states that their answers are undefined, as the table
       is.
     - none
   * - W8
     - "Lookup path" asked for the family's count of probe-work credits,
       while intake needs 48 free.
     - low
     - Corrected.
     - t_filter_credit 41
   * - W9
     - The headroom with credits out after a lowered pool was not
       specified.
     - low
     - The headroom is signed and a lowered pool holds intake until
       enough credits return.
     - t_probe_pool 43

The age order of the probe lane's request register (displacement, the
retry rule and the give-way rules of the stages ahead of it) was written
into design.rst and read by a reviewer who had no part in it and saw only
the requirements and that design (rows P1 to P6). design.rst holds the
fixes.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - P1
     - A lookup X returns to the ready set while its lane's request
       register, spare, key register and P2 hold younger lookups. The
       younger request loses every cycle to requests of the other lane
       that are older than it but younger than X, so X waits in the pick
       for about 380 cycles while only younger probes are granted.
     - medium
     - P2 and the key register give way to an older lookup behind them,
       and the lookup they held returns to the ready set, so X reaches the
       request register in its own four cycles through the pick and
       displaces the younger request.
     - dv/unit/prb (older lookup behind younger ones under contention),
       t_eq4_bound and t_bound_mix lines of testlist_perf.txt
   * - P2
     - A displaced lookup went back through the pick, up to three cycles
       without any grant per displacement, which the bound did not count.
     - medium
     - The displaced request moves into the spare with its hashed probe,
       and the spare's lookup, which is younger, returns to the ready set.
     - dv/unit/prb
   * - P3
     - "Stage hand-over", "Lookup path" and "Timing of one probe" still
       described an unconditional retry and the spare ahead of the key.
     - low
     - Rewritten for the age order.
     - none
   * - P4
     - The count of younger grants while X waits named the read and
       decision stages, which get no further grant, and left out P2.
     - low
     - Corrected: at most one each from the request register, spare, key
       register and P2, within X's four cycles through the pick.
     - dv/unit/prb
   * - P5
     - The arbiter's age order must also take a load into an empty request
       register, or it compares with a stale slot.
     - low
     - Each lane reports every load of its request register, into an
       empty register included, with the slot it loads.
     - formal/jl_prb
   * - P6
     - "An ECC fall-back delays at most one other result" understated the
       delay of a run of results back to back.
     - low
     - Corrected: each result of the run is one cycle late.
     - none

The give-way rules and the displacement into the spare were read by a
second reviewer under the same rules (rows Q1 to Q4).

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - Q1
     - X waits in the spare behind an older request R that the other lane
       blocks. An even older V reaches the key register and displaces R
       into the spare, which sends X back through the pick. No probe of
       the lane older than X is granted in two of X's extra cycles.
     - medium
     - Not fixed. A restart is caused only by an older lookup arriving
       behind, and costs at most two such cycles, but the count of
       restarts is bounded only by the older lookups' trips. Listed with
       the open cases of the bound.
     - t_eq4_bound 113 to 115, t_bound_mix (worst latencies printed)
   * - Q2
     - "Context" said the context is written only on arrival and on
       return. Built that way, a lookup sent back after its retry got in
       would probe a length again and return a second credit.
     - low
     - "Context" states that ``pos`` and ``top`` are written at every
       miss with lengths left and every unclean probe, as the lane does.
     - dv/unit/prb, formal/jl_prb
   * - Q3
     - The arbiter's age order was described as loading on grants and
       displacements only, which misses a load into an empty register.
     - low
     - Every load is reported, as in P5.
     - formal/jl_prb
   * - Q4
     - Five sentences overstated the rules: the bypass sentence (level one
       lags a cycle), "the oldest lookup with a probe ready", the younger
       retries during a fall-back, "only under bank contention", and which
       enables wait for the grant.
     - low
     - Rewritten. The give-way tests do not wait for the grant.
     - none
